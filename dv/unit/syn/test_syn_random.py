"""ers_syn: random codewords of random profiles of every table (both fields, shortened, odd
n-k, fcr 0/1/120/1022, punctured), 0..t errors and beyond capacity, random erasure flags,
back to back with random valid/ready stalls on both sides."""

import pyuvm

from model.rs_model import profile_sets
from syn_base_test import SynBaseTest


@pyuvm.test()
class SynRandomTest(SynBaseTest):
    async def body(self):
        count = 70 if self.params.p == 16 else 45
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = self.rng.choice(idx)
                case = self.random_case(rows[pi], beyond=self.rng.random() < 0.2)
                self.send_case(case, pi, desc=f"table {set_name}")
            await self.drain()
        self.logger.info(f"checked {self.sb.matched} codewords")
