"""ers_csee: ordering of the two outputs under independent backpressure. ers_dec_if: "one
transfer per codeword, after the codeword's last errata row"; the unit's specification: a
decision is offered only from the cycle after its codeword's last errata row was taken. With
random ready on both outputs, in three mixes (decision sink mostly ready and errata sink
often stalled, the reverse, both rarely ready), every decision must be first offered after
the cycle in which its codeword's last errata row was taken (checked in every test of the
bench). Values are checked as in every test; short codewords (B of a few rows) are frequent,
so several decisions wait at once."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeDecOrderTest(CseeBaseTest):
    errata_ready = 0.5
    dec_ready = 0.9

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[-1]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        short = sorted(idx, key=lambda i: rows[i].beats(self.params.p))[:2]
        for err_rdy, dec_rdy in ((0.5, 0.9), (0.9, 0.2), (0.3, 0.3)):
            self.err_sink.ready_prob = err_rdy
            self.dec_sink.ready_prob = dec_rdy
            for _ in range(30):
                pi = self.rng.choice(short if self.rng.random() < 0.6 else idx)
                if self.rng.random() < 0.8:
                    self.send_case(self.random_decodable(rows[pi]), pi)
                else:
                    self.send_beyond(self.random_beyond(rows[pi]), pi)
            await self.drain()
        self.report_stats()
