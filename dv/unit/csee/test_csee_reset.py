"""ers_csee: synchronous reset while a codeword is being scanned, the next one waits in the
start-value set, rows and decisions sit in the output queues, and the erasure-flag FIFO holds
flags of codewords whose results have not come (among them erasure overflows with every valid
position flagged) and a codeword's flags have stopped part way (the reset comes while a
codeword's flags are being sent, when any are left); then fresh traffic that must be
exact, with nothing from before the reset (an output of an old codeword fails the in-order
scoreboards by its context; flags left from before the reset would mark the new codewords'
error positions as erasures and fail their decisions)."""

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
        self.hold_from = None
        # Results from the codeword number hold_from on wait (their flags go in).
        self.in_gate = lambda item: self.hold_from is None or item["_n"] < self.hold_from
        count = 0
        for _ in range(4):
            for k in range(7):
                pi = self.rng.choice(idx)
                if k < 5:
                    self.send_case(self.random_decodable(rows[pi]), pi)
                else:
                    self.send_overflow(rows[pi], pi, all_flags=True,
                                       desc="erasure overflow, every position flagged")
                self.src.queue[-1]["_n"] = count
                count += 1
            self.hold_from = count - 3
            await self.engine.cycles(self.rng.randrange(3, 80))
            for _ in range(300):
                cur = self.flags_src.cur
                if cur is not None and not cur["sof"] or self.flags_src.idle():
                    break
                await self.engine.next_cycle()
            self.flush_all()
            await self.engine.apply_reset(self.rng.randrange(1, 5))
            self.hold_from = None
            for _ in range(8):
                pi = self.rng.choice(idx)
                if self.rng.random() < 0.8:
                    self.send_case(self.random_decodable(rows[pi]), pi)
                else:
                    self.send_overflow(rows[pi], pi)
                self.src.queue[-1]["_n"] = count
                count += 1
            await self.drain()
