"""ers_era: synchronous reset in the middle of traffic (beats, captured erasures and
syndromes in flight), then fresh traffic that must be exact; nothing from before the reset
may appear."""

import pyuvm

from era_base_test import EraBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class EraResetTest(EraBaseTest):
    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for _ in range(3):
            for _ in range(6):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi)
            await self.engine.cycles(self.rng.randrange(20, 120))
            self.flush_all()
            await self.engine.apply_reset(self.rng.randrange(1, 5))
            for _ in range(8):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi)
            await self.drain()
