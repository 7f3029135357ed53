"""Synthetic solver results for the ers_csee bench: an error locator sigma with roots at chosen
positions (valid, pad, shortened region, at an erasure), a factor without roots, a double
root; an erasure locator gamma over chosen valid positions (the punctured ones always among
them, as the erasure unit builds it); random evaluators. Positions are codeword positions i
(root alpha^-i). Every result keeps the limits a solver guarantees without degree failure:
sig_deg the degree of sigma and 2*sig_deg + n_era <= n-k. The erasure flags of each codeword
are gamma's roots (the base test frames them)."""

from model.rs_model import Profile, erasure_locator, irreducible_quadratic

# Profile tables of the frame shapes of the decision scan (one-row, two-row and odd-B codewords,
# odd B near the field order): (field, n, k, fcr, punctured); B and the pad z at P = 16
# (enterprise), P = 4 (boot) or P = 32 (wide) in the comments.
SHORT_TABLES = {
    "enterprise": {
        "one and two rows": [
            Profile(8, 16, 6, 0, 0),  # B 1, z 0
            Profile(10, 13, 5, 3, 2),  # B 1, z 3
            Profile(8, 32, 20, 1, 0),  # B 2, z 0
            Profile(8, 27, 3, 0, 4),  # B 2, z 5
            Profile(10, 3, 1, 0, 0),  # B 1, z 13
            Profile(8, 18, 2, 200, 1),  # B 2, z 14
            Profile(10, 31, 1, 7, 0),  # B 2, z 1
            None,
        ],
        "odd B": [
            Profile(8, 240, 224, 0, 0),  # B 15, z 0: half row at 254..239, 239 valid
            Profile(10, 1008, 976, 2, 1),  # B 63, z 0: half row at 1022..1007, 1007 valid
            Profile(10, 40, 10, 0, 0),  # B 3, z 8
            Profile(8, 233, 201, 5, 3),  # B 15, z 7: half row at 254..239, pad and shortened
            Profile(8, 48, 16, 1, 0),  # B 3, z 0
            Profile(10, 1000, 984, 1, 0),  # B 63, z 8
            Profile(8, 17, 15, 0, 0),  # B 2, z 15
            Profile(8, 80, 50, 0, 2),  # B 5, z 0
        ],
    },
    "wide": {
        "one and two rows": [
            Profile(8, 32, 20, 0, 0),  # B 1, z 0
            Profile(10, 29, 5, 3, 2),  # B 1, z 3
            Profile(8, 64, 32, 1, 0),  # B 2, z 0
            Profile(8, 59, 27, 0, 4),  # B 2, z 5
            Profile(10, 3, 1, 0, 0),  # B 1, z 29
            Profile(8, 34, 2, 200, 1),  # B 2, z 30
            Profile(10, 63, 31, 7, 0),  # B 2, z 1
            None,
        ],
        "odd B": [
            Profile(8, 224, 208, 0, 0),  # B 7, z 0: half row at 254..223, 223 valid
            Profile(10, 992, 960, 2, 1),  # B 31, z 0: half row at 1022..991, 991 valid
            Profile(10, 80, 50, 0, 0),  # B 3, z 16
            Profile(8, 217, 185, 5, 3),  # B 7, z 7: half row at 254..223, pad and shortened
            Profile(8, 96, 64, 1, 0),  # B 3, z 0
            Profile(10, 984, 968, 1, 0),  # B 31, z 8
            Profile(8, 33, 31, 0, 0),  # B 2, z 31
            Profile(8, 160, 130, 0, 2),  # B 5, z 0
        ],
    },
    "boot": {
        "one row": [Profile(8, 4, 2, 0, 0), Profile(10, 3, 1, 5, 1)],  # B 1, z 0 and 1
        "two rows": [Profile(8, 8, 2, 1, 0), Profile(10, 7, 1, 0, 2)],  # B 2, z 0 and 1
        # B 63 and 255, z 0: half rows at 254..251 and 1022..1019, 251 and 1019 valid
        "odd B near the field order": [Profile(8, 252, 244, 0, 0),
                                       Profile(10, 1020, 1012, 3, 1)],
        "odd B": [Profile(10, 9, 3, 0, 1), Profile(8, 19, 11, 2, 0)],  # B 3 and 5, z 3 and 1
    },
}


class CseeStimulus:
    def __init__(self, test):
        self.test = test
        self.rng = test.rng

    def random_omega(self, prof):
        return [self.rng.randrange(prof.gf.size) for _ in range(prof.nk)]

    def locator(self, prof, positions):
        return prof.gf.poly_from_roots_inv(positions)

    def erasures(self, prof, e, include=(), avoid=()):
        """e erasure positions: the punctured ones, the given ones, then random valid ones
        outside avoid."""
        pos = list(dict.fromkeys(list(range(prof.punct)) + list(include)))
        free = [i for i in range(prof.n) if i not in pos and i not in set(avoid)]
        pos += self.rng.sample(free, max(0, e - len(pos)))
        return pos

    def valid_roots(self, prof, d, include=(), avoid=()):
        """d distinct valid positions (0..n-1), the given ones first, none in avoid."""
        pos = list(dict.fromkeys(include))
        avoid = set(avoid)
        free = [i for i in range(prof.n) if i not in pos and i not in avoid]
        pos += self.rng.sample(free, d - len(pos))
        return pos

    def max_deg(self, prof, e):
        return min(self.test.params.t_max, (prof.nk - e) // 2)

    def send_roots(self, prof, idx, positions, desc, era=None, extra=None, omega=None):
        """sigma with roots at the positions (times an optional extra factor), gamma over era
        (default: the punctured positions and random others, disjoint from the positions, as
        many as the degree leaves room for), a random evaluator; sig_deg = sigma's degree."""
        gf = prof.gf
        sigma = self.locator(prof, positions)
        if extra is not None:
            sigma = gf.poly_mul(sigma, extra)
        deg = len(sigma) - 1
        if era is None:
            room = prof.nk - 2 * deg
            e = self.rng.randrange(prof.punct, room + 1) if room >= prof.punct else prof.punct
            era = self.erasures(prof, e, avoid=positions)
        gamma = erasure_locator(prof, era)
        if omega is None:
            omega = self.random_omega(prof)
        return self.test.send(prof, idx, sigma, gamma, omega, deg, len(era), desc=desc)

    def pad_positions(self, prof):
        """Front-pad positions n..n+z-1 that do not alias a valid position."""
        p = self.test.params.p
        order = prof.gf.order
        return [i for i in range(prof.n, prof.top(p) + 1) if i < order]

    def aliased_pad(self, prof):
        """Front-pad positions whose X = alpha^i equals that of a valid position (n+z-1 >=
        2^m-1): (pad position, valid position it aliases)."""
        p = self.test.params.p
        order = prof.gf.order
        return [(i, i - order) for i in range(prof.n, prof.top(p) + 1) if i >= order]

    def shortened_positions(self, prof):
        """Positions above the scanned range: n+z .. order-1."""
        p = self.test.params.p
        return list(range(prof.top(p) + 1, prof.gf.order))

    def phantom_positions(self, prof):
        """For odd B, the positions whose X = alpha^i the second half of the last pair row of
        the decision scan would evaluate (row B, lane l: position -1-l, that is 2^m-2-l):
        (position, valid) for each lane; empty for even B."""
        p = self.test.params.p
        if prof.beats(p) % 2 == 0:
            return []
        order = prof.gf.order
        return [(order - 1 - lane, order - 1 - lane < prof.n) for lane in range(p)]

    def send_directed(self, prof, pi):
        """The directed root placements of one profile: sigma roots at the first (n-1) and
        last (0) valid positions; at position 0 where the pad position n+z-1 aliases it
        (n+z-1 >= 2^m-1), with an error and with an erasure there (the pad lane is never
        counted and gets no value); at every pad position that does not alias; in the
        shortened region above the scan; for odd B at every position that the second half of
        the last pair row aliases (2^m-2-l: a valid root there counts once, a shortened one
        never); a factor of sigma without roots in the field and a double root of sigma; a
        sigma root at an erasure position and at a punctured position (a double root of psi);
        sig_deg 0 with and without erasures; sig_deg at its limit with all roots valid;
        erasures only with e = n-k; erasures at 0 and n-1."""
        rng = self.rng
        nk, pu, n = prof.nk, prof.punct, prof.n
        punct = list(range(pu))
        dmax = self.max_deg(prof, pu)
        d = min(max(2, nk // 4), dmax)
        send = self.send_roots
        roots = self.valid_roots

        def base(k, include=(), avoid=()):
            return roots(prof, k, include, avoid=punct + list(avoid))

        if d >= 1:
            send(prof, pi, base(d, [n - 1]), "root at n-1")
            send(prof, pi, base(d, [0]) if not pu else roots(prof, d, [0]),
                 "root at 0" + (" (punctured: an erasure)" if pu else ""))
        if d >= 2:
            send(prof, pi, base(d, [n - 1, 0]) if not pu else roots(prof, d, [n - 1, 0]),
                 "roots at 0 and n-1")
        send(prof, pi, [], "sig_deg 0, no erasures but the punctured", era=punct)
        send(prof, pi, [], "sig_deg 0 with erasures")
        send(prof, pi, base(dmax), "sig_deg at its limit", era=punct)
        send(prof, pi, [], "erasures only, e = n-k", era=self.erasures(prof, nk))
        if nk - pu >= 2:
            e_ends = self.erasures(prof, min(nk, pu + 2), include=[n - 1, 0])
            send(prof, pi, base(min(self.max_deg(prof, len(e_ends)), d), avoid=e_ends),
                 "erasures at 0 and n-1", era=e_ends)
        if pu and dmax >= 1:
            send(prof, pi, roots(prof, dmax, [rng.choice(punct)]),
                 "sigma root at a punctured position", era=punct)
        if dmax >= 1 and nk - pu >= 3:
            era = self.erasures(prof, pu + 1)
            k = self.max_deg(prof, len(era))
            if k >= 1:
                send(prof, pi, roots(prof, k - 1, avoid=era) + [era[-1]],
                     "sigma root at an erasure", era=era)
        for i, alias in self.aliased_pad(prof) if d >= 1 else []:
            send(prof, pi, base(d, [alias]) if alias >= pu else roots(prof, d, [alias]),
                 f"root at {alias}, aliased by pad position {i}")
            era = self.erasures(prof, pu + 1, include=[alias])
            k = min(d, self.max_deg(prof, len(era)))
            send(prof, pi, roots(prof, k, avoid=era),
                 f"erasure at {alias}, aliased by pad position {i}", era=era)
        if dmax >= 1:
            for i in self.pad_positions(prof):
                send(prof, pi, base(d - 1) + [i], f"root at pad {i}")
            outside = self.shortened_positions(prof)
            for i in rng.sample(outside, min(3, len(outside))):
                send(prof, pi, base(d - 1) + [i], f"root at shortened position {i}")
            for i, valid in self.phantom_positions(prof):
                if valid:
                    send(prof, pi, base(d, [i]) if i >= pu else roots(prof, d, [i]),
                         f"root at {i}, aliased by the second half of the last pair row")
                else:
                    send(prof, pi, base(d - 1) + [i],
                         f"root at {i} outside the codeword, aliased by the second half of "
                         f"the last pair row")
        if d >= 2:
            quad = irreducible_quadratic(prof.gf, rng)
            send(prof, pi, base(d - 2), "factor without roots", extra=quad)
            dbl = base(d - 1)
            send(prof, pi, dbl, "double root", extra=self.locator(prof, [dbl[0]]))
