"""ers_csee: degree failures and erasure overflows interleaved with correctable codewords of
every profile: each gets its B errata rows and a decision with the reason of the
specification, the first cause in the order UNC_ERASURE_OVF, UNC_DEGREE_FAIL,
UNC_ROOT_COUNT: a degree failure on a result whose roots would pass (UNC_DEGREE_FAIL), a
degree failure on a sigma with a root outside the valid positions (UNC_DEGREE_FAIL), an
overflow as the solver hands it on (sigma = 1, omega = 0, gamma undefined, n_era above n-k:
a root count that would pass; UNC_ERASURE_OVF), an overflow with the degree failure also set
(UNC_ERASURE_OVF). n_era passes through and n_err is 0 in every one; the correctable
neighbours stay exact."""

import pyuvm

from csee_base_test import CseeBaseTest
from csee_stimulus import CseeStimulus
from model.rs_model import erasure_locator, profile_sets


@pyuvm.test()
class CseeFlagsTest(CseeBaseTest):
    async def body(self):
        stim = CseeStimulus(self)
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for kind in ("fail", "overflow", "fail_outside", "overflow_fail",
                             "fail", "overflow"):
                    self.send_case(self.random_decodable(prof), pi)
                    if kind == "fail":
                        self.send_loc(prof, pi, self.loc_with_fail(self.random_decodable(prof)),
                                      desc="degree failure")
                    elif kind == "fail_outside":
                        out = stim.pad_positions(prof) + stim.shortened_positions(prof)
                        dmax = stim.max_deg(prof, prof.punct)
                        if out and dmax >= 1:
                            pos = stim.valid_roots(prof, dmax - 1) + [rng.choice(out)]
                            self.send(prof, pi, stim.locator(prof, pos),
                                      erasure_locator(prof, range(prof.punct)),
                                      stim.random_omega(prof), dmax, prof.punct, fail=1,
                                      desc="degree failure and a root outside")
                    elif kind == "overflow":
                        self.send_overflow(prof, pi)
                    else:
                        self.send_overflow(prof, pi, fail=1,
                                           desc="erasure overflow and degree failure")
            await self.drain()
