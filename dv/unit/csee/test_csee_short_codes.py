"""ers_csee: the frame shapes of the decision scan, on profile tables of this test: one-row
codewords (B = 1, with and without front pad), two-row codewords (B = 2: one pair row), odd B
(the second half of the last pair row lies outside the codeword), odd B with the codeword's
top near the field order (RS(240,224) and RS(1008,976) at P = 16, RS(252,244) and
RS(1020,1012) at P = 4: that half row evaluates alpha^-i of valid positions 2^m-2-l, which
must count once, or of shortened ones, which must never count), both fields, punctured codes,
fcr values other than 0. Per profile: the directed root placements of CseeStimulus.
send_directed (pad, shortened, aliased, erasure and punctured roots, double roots, a factor
without roots), then random decodable words (errors and erasures, 2v+e <= n-k), words beyond
the radius, degree failures and erasure overflows, with random stalls on every interface."""

import pyuvm

from csee_base_test import CseeBaseTest
from csee_stimulus import SHORT_TABLES, CseeStimulus


@pyuvm.test()
class CseeShortCodesTest(CseeBaseTest):
    async def body(self):
        stim = CseeStimulus(self)
        rng = self.rng
        for set_name, rows in SHORT_TABLES[self.params.config].items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                stim.send_directed(prof, pi)
                for _ in range(4):
                    self.send_case(self.random_decodable(prof, keep=rng.choice((0.0, 0.5))), pi,
                                   desc=f"table {set_name}")
                for _ in range(2):
                    self.send_beyond(self.random_beyond(prof), pi, desc=f"table {set_name}")
                self.send_loc(prof, pi, self.loc_with_fail(self.random_decodable(prof)),
                              desc="degree failure")
                self.send_overflow(prof, pi)
            await self.drain()
