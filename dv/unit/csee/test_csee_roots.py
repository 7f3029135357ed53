"""ers_csee: directed root placements on every profile of every table: roots at the first
(n-1) and last (0) positions; at position 0 where the pad position n+z-1 aliases it (n =
2^m-1); at every pad position that does not alias (uncorrectable, UNC_ROOT_COUNT); in the
shortened region above the scan (UNC_ROOT_COUNT); a factor without roots in the field and a
double root (UNC_ROOT_COUNT); lam_deg 0; lam_deg n-k with all roots valid; roots on the
punctured positions."""

import pyuvm

from csee_base_test import CseeBaseTest
from csee_stimulus import CseeStimulus
from model.rs_model import irreducible_quadratic, profile_sets


@pyuvm.test()
class CseeRootsTest(CseeBaseTest):
    async def body(self):
        stim = CseeStimulus(self)
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                nk = prof.nk
                d = max(2, nk // 2)
                send = stim.send_roots
                send(prof, pi, stim.valid_roots(prof, d, [prof.n - 1]), "root at n-1")
                send(prof, pi, stim.valid_roots(prof, d, [0]), "root at 0")
                send(prof, pi, stim.valid_roots(prof, d, [0, prof.n - 1]), "roots at 0 and n-1")
                send(prof, pi, [], "lam_deg 0")
                send(prof, pi, stim.valid_roots(prof, nk), "lam_deg n-k")
                if prof.punct:
                    send(prof, pi, stim.valid_roots(prof, d, range(prof.punct)),
                         "roots on the punctured positions", n_era=prof.punct)
                for i in stim.pad_positions(prof):
                    send(prof, pi, stim.valid_roots(prof, d - 1) + [i], f"root at pad {i}")
                outside = stim.shortened_positions(prof)
                for i in rng.sample(outside, min(3, len(outside))):
                    send(prof, pi, stim.valid_roots(prof, d - 1) + [i],
                         f"root at shortened position {i}")
                quad = irreducible_quadratic(prof.gf, rng)
                send(prof, pi, stim.valid_roots(prof, d - 2), "factor without roots",
                     extra=quad)
                dbl = stim.valid_roots(prof, d - 1)
                send(prof, pi, dbl, "double root", extra=stim.locator(prof, [dbl[0]]))
            await self.drain()
        self.logger.info(f"checked {self.sb_dec.matched} codewords ({self.stats})")
