"""The specification's decision rule, computed in the unit benches from the solver's error
locator, the codeword's erasure positions and its profile (the architecture chapter, "Decode
pipeline and latency budget": the decision scan and the success rule; the ers_dec_if header).

A codeword is correctable when there is no erasure overflow, no degree failure of the solver,
and the roots of sigma found at the valid positions i < n that are not erasures equal the
degree of sigma. Position i is a root where sigma(alpha^-i) = 0; the front pad positions
(i >= n) never count, punctured positions (erasures) count as erasures, so a root of sigma
there is not counted. reason is the first cause in the order overflow, degree failure, root
count; n_err is the degree when correctable, else 0.

The erasure positions are those of the codeword's erasure flags (its decode stream), not the
roots of gamma: the rule is evaluated here term by term from the field's log and antilog
tables, independently of the model's chien_decision, which takes the erasures from gamma.
"""

from dataclasses import dataclass

from model.rs_model import UNC_DEGREE_FAIL, UNC_ERASURE_OVF, UNC_NONE, UNC_ROOT_COUNT


REASON_NAMES = {UNC_NONE: "UNC_NONE", UNC_ERASURE_OVF: "UNC_ERASURE_OVF",
                UNC_DEGREE_FAIL: "UNC_DEGREE_FAIL", UNC_ROOT_COUNT: "UNC_ROOT_COUNT"}


@dataclass(frozen=True)
class Decision:
    ok: bool
    reason: int
    n_err: int
    roots: tuple  # counted roots: valid, non-erased positions with sigma(alpha^-i) = 0


def sigma_roots(prof, sigma, erasures=()):
    """Positions i < n, not in erasures, with sigma(alpha^-i) = 0 (sum of the terms
    sigma_j alpha^(-i*j) from the log tables)."""
    gf = prof.gf
    order = gf.order
    era = set(erasures)
    terms = [(j, gf.log[c]) for j, c in enumerate(sigma) if c]
    out = []
    for i in range(prof.n):
        if i in era:
            continue
        acc = 0
        for j, lc in terms:
            acc ^= gf.exp[(lc - i * j) % order]
        if acc == 0:
            out.append(i)
    return tuple(out)


def decide(prof, sigma, sig_deg, erasures, fail, overflow):
    """The decision for an error locator sigma (coefficients, lowest first) of degree sig_deg
    (the interface's degree), the erasure positions of the codeword, and the solver's flags.
    With overflow the roots are not looked at."""
    if overflow:
        return Decision(ok=False, reason=UNC_ERASURE_OVF, n_err=0, roots=())
    roots = sigma_roots(prof, sigma, erasures)
    if fail:
        return Decision(ok=False, reason=UNC_DEGREE_FAIL, n_err=0, roots=roots)
    if len(roots) != sig_deg:
        return Decision(ok=False, reason=UNC_ROOT_COUNT, n_err=0, roots=roots)
    return Decision(ok=True, reason=UNC_NONE, n_err=sig_deg, roots=roots)
