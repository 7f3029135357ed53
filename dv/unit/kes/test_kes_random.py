"""ers_kes_bank: random codewords of every table's profiles: three in four decodable (0..t
errors with 0..n-k erasures), the rest beyond capacity or erasure overflow, back to back with
random valid/ready stalls on both sides."""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class KesRandomTest(KesBaseTest):
    async def body(self):
        count = 90 if self.params.p == 16 else 60
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = self.rng.choice(idx)
                prof = rows[pi]
                roll = self.rng.random()
                if roll < 0.1:
                    self.send_overflow(prof, pi)
                else:
                    self.send_case(self.random_case(prof, beyond=roll > 0.85), pi,
                                   desc=f"table {set_name}")
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
