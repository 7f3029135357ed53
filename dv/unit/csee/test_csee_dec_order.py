"""ers_csee: ordering of the two outputs under independent backpressure. ers_dec_if: "one
transfer per codeword, after the codeword's last errata row"; ers_errata_if: "the row's
codeword decision follows on ers_dec_if after its last row". With random ready on both
outputs (the decision sink more often ready than the errata sink), every decision must be
taken in or after the cycle of its codeword's last errata row. Values are checked as in every
test."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeDecOrderTest(CseeBaseTest):
    check_dec_order = True
    errata_ready = 0.5
    dec_ready = 0.9

    async def body(self):
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for _ in range(30):
            pi = self.rng.choice(idx)
            self.send_case(self.random_decodable(rows[pi]), pi)
        await self.drain()
        self.logger.info(f"checked {self.sb_dec.matched} codewords ({self.stats})")
