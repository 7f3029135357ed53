"""Synthetic solver results for the ers_csee bench: an error locator sigma with roots at chosen
positions (valid, pad, shortened region, at an erasure), a factor without roots, a double
root; an erasure locator gamma over chosen valid positions (the punctured ones always among
them, as the erasure unit builds it); random evaluators. Positions are codeword positions i
(root alpha^-i). Every result keeps the limits a solver guarantees without degree failure:
sig_deg the degree of sigma and 2*sig_deg + n_era <= n-k."""

from model.rs_model import erasure_locator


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
