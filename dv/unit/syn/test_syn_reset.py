"""ers_syn: synchronous reset in the middle of traffic (a codeword half accepted, results
pending), then fresh traffic: after reset every codeword's syndromes must be exact and
nothing from before the reset may appear."""

import pyuvm

from model.rs_model import profile_sets
from syn_base_test import SynBaseTest


@pyuvm.test()
class SynResetTest(SynBaseTest):
    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for rnd in range(3):
            for _ in range(6):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi)
            # Let part of the traffic through, then reset with beats and results in flight.
            await self.engine.cycles(self.rng.randrange(20, 120))
            self.src.flush()
            self.sb.flush()
            self.last_beat.clear()
            await self.engine.apply_reset(self.rng.randrange(1, 5))
            for _ in range(8):
                pi = self.rng.choice(idx)
                self.send_case(self.random_case(rows[pi]), pi)
            await self.drain()
