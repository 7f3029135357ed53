"""ers_csee: degree failures and erasure overflows interleaved with correctable codewords of
every profile: each gets its B errata rows and a decision with the reason of the
specification (UNC_ERASURE_OVF, UNC_DEGREE_FAIL), and the correctable neighbours stay exact."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeFlagsTest(CseeBaseTest):
    async def body(self):
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                for kind in ("fail", "overflow", "fail", "overflow"):
                    self.send_case(self.random_decodable(prof), pi)
                    case = self.random_decodable(prof)
                    if kind == "fail":
                        self.send(prof, pi, case.lam, case.omega, case.n_era + case.n_err,
                                  case.n_era, fail=1, desc="degree failure")
                    else:
                        self.send(prof, pi, case.lam, case.omega, case.n_era + case.n_err,
                                  rng.randrange(64), overflow=1, desc="erasure overflow")
            await self.drain()
        self.logger.info(f"checked {self.sb_dec.matched} codewords ({self.stats})")
