"""ers_csee: directed root placements on every profile of every table: sigma roots at the
first (n-1) and last (0) valid positions; at position 0 where the pad position n+z-1 aliases
it (n = 2^m-1), with an error and with an erasure there (the pad lane is never counted and
gets no value); at every pad position that does not alias (uncorrectable, UNC_ROOT_COUNT); in
the shortened region above the scan (UNC_ROOT_COUNT); a factor of sigma without roots in the
field and a double root of sigma (UNC_ROOT_COUNT); a sigma root at an erasure position and
at a punctured position (a double root of psi: UNC_ROOT_COUNT); sig_deg 0 with and without
erasures; sig_deg at its limit with all roots valid; erasures only with e = n-k; erasures at
0 and n-1."""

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
                nk, pu, n = prof.nk, prof.punct, prof.n
                punct = list(range(pu))
                dmax = stim.max_deg(prof, pu)
                d = min(max(2, nk // 4), dmax)
                send = stim.send_roots
                roots = stim.valid_roots

                def base(k, include=(), avoid=()):
                    return roots(prof, k, include, avoid=punct + list(avoid))

                send(prof, pi, base(d, [n - 1]), "root at n-1")
                send(prof, pi, base(d, [0]) if not pu else roots(prof, d, [0]),
                     "root at 0" + (" (punctured: an erasure)" if pu else ""))
                if d >= 2:
                    send(prof, pi, base(d, [n - 1, 0]) if not pu else roots(prof, d, [n - 1, 0]),
                         "roots at 0 and n-1")
                send(prof, pi, [], "sig_deg 0, no erasures but the punctured", era=punct)
                send(prof, pi, [], "sig_deg 0 with erasures")
                send(prof, pi, base(dmax), "sig_deg at its limit", era=punct)
                send(prof, pi, [], "erasures only, e = n-k",
                     era=stim.erasures(prof, nk))
                if nk - pu >= 2:
                    e_ends = stim.erasures(prof, min(nk, pu + 2), include=[n - 1, 0])
                    send(prof, pi, base(min(stim.max_deg(prof, len(e_ends)), d), avoid=e_ends),
                         "erasures at 0 and n-1", era=e_ends)
                if pu and dmax >= 1:
                    send(prof, pi, roots(prof, dmax, [rng.choice(punct)]),
                         "sigma root at a punctured position", era=punct)
                if dmax >= 1 and nk - pu >= 3:
                    era = stim.erasures(prof, pu + 1)
                    k = stim.max_deg(prof, len(era))
                    if k >= 1:
                        send(prof, pi, roots(prof, k - 1, avoid=era) + [era[-1]],
                             "sigma root at an erasure", era=era)
                for i, alias in stim.aliased_pad(prof):
                    send(prof, pi, base(d, [alias]) if alias >= pu else roots(prof, d, [alias]),
                         f"root at {alias}, aliased by pad position {i}")
                    era = stim.erasures(prof, pu + 1, include=[alias])
                    k = min(d, stim.max_deg(prof, len(era)))
                    send(prof, pi, roots(prof, k, avoid=era),
                         f"erasure at {alias}, aliased by pad position {i}", era=era)
                if dmax >= 1:
                    for i in stim.pad_positions(prof):
                        send(prof, pi, base(d - 1) + [i], f"root at pad {i}")
                    outside = stim.shortened_positions(prof)
                    for i in rng.sample(outside, min(3, len(outside))):
                        send(prof, pi, base(d - 1) + [i], f"root at shortened position {i}")
                if d >= 2:
                    quad = irreducible_quadratic(prof.gf, rng)
                    send(prof, pi, base(d - 2), "factor without roots", extra=quad)
                    dbl = base(d - 1)
                    send(prof, pi, dbl, "double root", extra=stim.locator(prof, [dbl[0]]))
            await self.drain()
        self.report_stats()
