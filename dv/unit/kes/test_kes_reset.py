"""ers_kes_bank: synchronous reset while both solvers hold codewords and results wait, then
fresh traffic that must be exact; nothing from before the reset may appear."""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class KesResetTest(KesBaseTest):
    out_ready = 0.3

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for _ in range(3):
            for _ in range(6):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi)
            await self.engine.cycles(self.rng.randrange(10, 60))
            self.flush_all()
            await self.engine.apply_reset(self.rng.randrange(1, 5))
            for _ in range(8):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi)
            await self.drain()
