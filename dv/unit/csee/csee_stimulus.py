"""Synthetic solver results for the ers_csee bench: locators with roots at chosen positions
(valid, pad, shortened region), a factor without roots, a double root, and random
evaluators. Positions are codeword positions i (root alpha^-i)."""


class CseeStimulus:
    def __init__(self, test):
        self.test = test
        self.rng = test.rng

    def random_omega(self, prof):
        return [self.rng.randrange(prof.gf.size) for _ in range(prof.nk)]

    def locator(self, prof, positions):
        return prof.gf.poly_from_roots_inv(positions)

    def valid_roots(self, prof, d, include=()):
        """d distinct valid positions (0..n-1), the given ones first."""
        pos = list(dict.fromkeys(include))
        free = [i for i in range(prof.n) if i not in pos]
        pos += self.rng.sample(free, d - len(pos))
        return pos

    def send_roots(self, prof, idx, positions, desc, n_era=None, extra=None):
        """A locator with roots at the positions (times an optional extra factor), a random
        evaluator, lam_deg = the locator's degree."""
        gf = prof.gf
        lam = self.locator(prof, positions)
        if extra is not None:
            lam = gf.poly_mul(lam, extra)
        deg = len(lam) - 1
        if n_era is None:
            n_era = self.rng.randrange(0, min(deg, len(positions)) + 1)
        return self.test.send(prof, idx, lam, self.random_omega(prof), deg, n_era, desc=desc)

    def pad_positions(self, prof):
        """Front-pad positions n..n+z-1 that do not alias a valid position."""
        p = self.test.params.p
        order = prof.gf.order
        return [i for i in range(prof.n, prof.top(p) + 1) if i < order]

    def shortened_positions(self, prof):
        """Positions above the scanned range: n+z .. order-1."""
        p = self.test.params.p
        return list(range(prof.top(p) + 1, prof.gf.order))
