"""ers_csee: directed root placements on every profile of every table (CseeStimulus.
send_directed): sigma roots at the first (n-1) and last (0) valid positions; at position 0
where the pad position n+z-1 aliases it (n = 2^m-1), with an error and with an erasure there
(the pad lane is never counted and gets no value); at every pad position that does not alias
(uncorrectable, UNC_ROOT_COUNT); in the shortened region above the scan (UNC_ROOT_COUNT); for
odd B (enterprise RS(100,80), RS(528,514), RS(40,8), RS(1001,979); boot RS(100,93)) at every
position that the second half of the last pair row aliases; a factor of sigma without roots in
the field and a double root of sigma (UNC_ROOT_COUNT); a sigma root at an erasure position and
at a punctured position (a double root of psi, the erasure flagged on era_flags:
UNC_ROOT_COUNT); sig_deg 0 with and without erasures; sig_deg at its limit with all roots
valid; erasures only with e = n-k; erasures at 0 and n-1."""

import pyuvm

from csee_base_test import CseeBaseTest
from csee_stimulus import CseeStimulus
from model.rs_model import profile_sets


@pyuvm.test()
class CseeRootsTest(CseeBaseTest):
    async def body(self):
        stim = CseeStimulus(self)
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                stim.send_directed(rows[pi], pi)
            await self.drain()
