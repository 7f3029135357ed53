"""ers_csee: synchronous reset while a codeword is being scanned, the next one waits in the
start-value set and rows and decisions sit in the output queues; then fresh traffic that must
be exact, with nothing from before the reset (an output of an old codeword fails the in-order
scoreboards by its context)."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeResetTest(CseeBaseTest):
    errata_ready = 0.5
    dec_ready = 0.5

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for _ in range(4):
            for _ in range(5):
                pi = self.rng.choice(idx)
                self.send_case(self.random_decodable(rows[pi]), pi)
            await self.engine.cycles(self.rng.randrange(3, 80))
            self.flush_all()
            await self.engine.apply_reset(self.rng.randrange(1, 5))
            for _ in range(8):
                pi = self.rng.choice(idx)
                if self.rng.random() < 0.8:
                    self.send_case(self.random_decodable(rows[pi]), pi)
                else:
                    self.send_overflow(rows[pi], pi)
            await self.drain()
        self.report_stats()
