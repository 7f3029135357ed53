"""ers_csee: timing with no stalls and both outputs always ready. First isolated codewords of
every profile (the unit empty before each): latencies against the architecture's budget
(start 1 cycle after the solver, B rows, decision 3 cycles after the last row: B+4 from the
solver result to the decision; a miss is reported, not failed). Then back-to-back results of
mixed profiles with both outputs always ready: the architecture has the Chien search start
the next codeword in the cycle after the previous one's last row, so the errata rows of the
run must come one per cycle with no gap (a gap fails the test; rows per cycle is a figure).
Values are checked as in every test."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeFullRateTest(CseeBaseTest):
    in_stall = 0.0
    errata_ready = 1.0
    dec_ready = 1.0

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for pi in idx:
            for _ in range(2):
                self.send_case(self.random_decodable(rows[pi]), pi)
                await self.drain()
        self.report_latency("isolated codewords")
        start = len(self.err_sink.received)
        nrows = 0
        for _ in range(40):
            pi = self.rng.choice(idx)
            self.send_case(self.random_decodable(rows[pi]), pi)
            nrows += rows[pi].beats(self.params.p)
        await self.drain()
        cycles = [item["_cycle"] for item in self.err_sink.received[start:]]
        span = cycles[-1] - cycles[0] + 1
        self.figure(f"csee P={self.params.p} back to back: {nrows} errata rows in {span} cycles "
                    f"({nrows / span:.3f} rows/cycle, target 1.000)")
        gaps = [(a, b) for a, b in zip(cycles, cycles[1:]) if b != a + 1]
        if gaps:
            self.engine.error(f"back to back: {len(gaps)} gaps between errata rows with the "
                              f"results offered back to back and both outputs ready, first "
                              f"between cycles {gaps[0][0]} and {gaps[0][1]}")
