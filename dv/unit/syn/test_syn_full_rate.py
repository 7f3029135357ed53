"""ers_syn: back-to-back codewords of mixed profiles with no stalls (out_ready high). The
input must be taken one beat per cycle with no bubble, within or between codewords (the
sustained rate of the architecture's decode pipeline: every stage takes one codeword per B
cycles; the unit's result register lets the next codeword accumulate): a bubble fails the
test. The latency from the last beat to the syndromes is measured against the architecture's
2 cycles (figure; a miss is reported, not failed). Values are checked as in every test."""

import pyuvm

from model.rs_model import profile_sets
from syn_base_test import SynBaseTest


@pyuvm.test()
class SynFullRateTest(SynBaseTest):
    in_stall = 0.0
    out_ready = 1.0

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        total_beats = 0
        for _ in range(40):
            pi = self.rng.choice(idx)
            case = self.random_case(rows[pi])
            self.send_case(case, pi)
            total_beats += rows[pi].beats(self.params.p)
        await self.drain()
        fires = [c for c, _ in self.src.sent]
        span = fires[-1] - fires[0] + 1
        self.figure(f"syn P={self.params.p} full rate: {total_beats} beats in {span} cycles "
                    f"({total_beats / span:.3f} beats/cycle, target 1.000)")
        gaps = [(a, b) for a, b in zip(fires, fires[1:]) if b != a + 1]
        if gaps:
            self.engine.error(f"full rate: {len(gaps)} bubbles in the input with the input "
                              f"always offered and out_ready high, first between cycles "
                              f"{gaps[0][0]} and {gaps[0][1]}")
        self.report_latency("full rate")
