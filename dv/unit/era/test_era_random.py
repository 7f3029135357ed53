"""ers_era: random codewords of every table's profiles with 0..n-k erasures at random
positions (punctured positions always erased), one in ten over n-k (overflow), back to back
with random valid/ready stalls on all three interfaces."""

import pyuvm

from era_base_test import EraBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class EraRandomTest(EraBaseTest):
    async def body(self):
        count = 70 if self.params.p == 16 else 45
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi, desc=f"table {set_name}")
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
