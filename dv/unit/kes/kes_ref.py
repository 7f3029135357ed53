"""Expected results and checks of the solver bank's result (ers_loc_if), written from the
interface definition and the architecture chapter's "Solver result and Forney's formula":

  sigma  the error locator: prod (1 - X_i x) over the error positions only (an erasure is in
         Gamma even where the erased symbol is correct, and never in sigma), T_MAX+1
         coefficients, zero above sig_deg;
  gamma  the erasure locator of the input, passed on unchanged (undefined with overflow);
  omega  omega[j] = coefficient (n-k)+j of sigma(x) Gamma(x) S(x), S the plain syndromes;
         zero for j >= n-k; sigma and omega share one nonzero scale factor;
  fail   the degree failure of the errors' Berlekamp-Massey recursion on the Forney
         syndromes Q_0..Q_(n-k-e-1): deg sigma != L or 2L+e > n-k;
  overflow: sigma = 1, omega = 0, sig_deg = 0, fail = 0.

The Berlekamp-Massey solver here is the textbook (Massey) recursion with inverses, started
from 1, independent of the solver's inversionless form and of the model's erasure-seeded one.
Field arithmetic and the syndromes come from the model (dv/model/rs_model.py). Run this file
to self-test the checks (PYTHONPATH=dv python dv/unit/kes/kes_ref.py): the results of a scratch
RiBM of the errors' part pass them; the errata locator in place of sigma, a missing gamma, a
wrong omega scale and a success claimed with a wrong locator are caught.
"""

from collections import Counter
from dataclasses import dataclass

from model.rs_model import SYM_W, pad_list, poly_degree, unpack_list


class BenchModelError(RuntimeError):
    """The bench's own expected values disagree with each other."""


def errata_syndromes(prof, synd, gamma, e):
    """The solver input of ers_kes_if: Q_i = coefficient e+i of Gamma(x)S(x), i < n-k."""
    prod = prof.gf.poly_mul(list(synd), list(gamma))
    return pad_list(prod[e:], prof.nk)


def massey(gf, seq):
    """Shortest LFSR of a sequence (Massey 1969): (C, L) with C[0] = 1 and
    sum_j C_j s_(i-j) = 0 for L <= i < len(seq). C has len(seq)+1 entries."""
    size = len(seq) + 1
    conn = [1] + [0] * (size - 1)
    prev = list(conn)
    big_l = 0
    shift = 1
    last_d = 1
    for i, s_i in enumerate(seq):
        d = s_i
        for j in range(1, big_l + 1):
            d ^= gf.mul(conn[j], seq[i - j])
        if d == 0:
            shift += 1
            continue
        coef = gf.div(d, last_d)
        new = list(conn)
        for j in range(size - shift):
            if prev[j]:
                new[j + shift] ^= gf.mul(coef, prev[j])
        if 2 * big_l <= i:
            prev = conn
            big_l = i + 1 - big_l
            last_d = d
            shift = 1
        else:
            shift += 1
        conn = new
    return conn, big_l


def evaluator(prof, sigma, gamma, synd):
    """omega[j] = coefficient (n-k)+j of sigma(x) Gamma(x) S(x), j < n-k."""
    gf = prof.gf
    nk = prof.nk
    prod = gf.poly_mul(gf.poly_mul(list(sigma), list(gamma)), list(synd))
    return [prod[nk + j] if nk + j < len(prod) else 0 for j in range(nk)]


@dataclass
class KesExpect:
    """Expected result of one non-overflow solver input."""

    prof: object
    e: int
    synd: list  # plain syndromes, n-k entries
    gamma: list  # erasure locator, e+1 entries
    qsyn: list  # the solver input Q, n-k entries
    bm_sigma: list  # independent BM on Q_0..Q_(n-k-e-1), constant term 1, trimmed
    bm_len: int  # its length L
    bm_fail: bool  # deg != L or 2L+e > n-k
    known: bool  # the error positions are known and 2v+e <= n-k
    v: int = None  # error count (known only)
    sigma: list = None  # prod (1 - X_i x) over the errors (known only)
    omega: list = None  # evaluator of sigma (known only), n-k entries


def expect(prof, synd, gamma, e, err=None):
    """Expected result from the plain syndromes, the erasure locator and e; err: the error
    positions when known (a codeword with 2v+e <= n-k). The BM verdict is formed for every
    input; for a known correctable one it must give L = v and sigma (else BenchModelError)."""
    gf = prof.gf
    nk = prof.nk
    gamma = pad_list(list(gamma), e + 1)
    if gamma[0] != 1 or poly_degree(gamma) != e:
        raise BenchModelError(f"{prof.name}: erasure locator of degree {poly_degree(gamma)}, "
                              f"e = {e}")
    qsyn = errata_syndromes(prof, synd, gamma, e)
    conn, big_l = massey(gf, qsyn[:nk - e])
    deg = poly_degree(conn)
    bm_sigma = conn[:deg + 1]
    bm_fail = deg != big_l or 2 * big_l + e > nk
    exp = KesExpect(prof=prof, e=e, synd=list(synd), gamma=gamma, qsyn=qsyn,
                    bm_sigma=bm_sigma, bm_len=big_l, bm_fail=bm_fail,
                    known=err is not None and 2 * len(err) + e <= nk)
    if exp.known:
        exp.v = len(err)
        exp.sigma = gf.poly_from_roots_inv(sorted(err))
        exp.omega = evaluator(prof, exp.sigma, gamma, synd)
        if bm_fail or big_l != exp.v or pad_list(bm_sigma, nk + 1) != pad_list(exp.sigma, nk + 1):
            raise BenchModelError(f"{prof.name}: BM on the Forney syndromes (L {big_l}, "
                                  f"fail {bm_fail}) differs from the error locator of "
                                  f"{exp.v} known errors, e = {e}")
    return exp


def _diff(got, want):
    bad = [j for j in range(len(want)) if got[j] != want[j]]
    return (f"at {bad[:8]}: got {[hex(got[j]) for j in bad[:4]]} expected "
            f"{[hex(want[j]) for j in bad[:4]]}") if bad else ""


def check_result(exp, actual, t_max, gamma_in):
    """Mismatches of a non-overflow result (dict of the ers_loc_if fields as integers; sigma,
    gamma and omega packed) against exp: a list of (tag, text)."""
    prof = exp.prof
    gf = prof.gf
    nk = prof.nk
    e = exp.e
    ns = t_max + 1
    t2 = 2 * t_max
    out = []
    sigma = unpack_list(actual["sigma"], SYM_W, ns)
    omega = unpack_list(actual["omega"], SYM_W, t2)
    sig_deg = actual["sig_deg"]
    fail = actual["fail"]
    if actual["overflow"] != 0:
        out.append(("overflow", "overflow set"))
    if actual["n_era"] != e:
        out.append(("n_era", f"n_era {actual['n_era']}, expected {e}"))
    if actual["gamma"] != gamma_in:
        got = unpack_list(actual["gamma"], SYM_W, t2 + 1)
        want = unpack_list(gamma_in, SYM_W, t2 + 1)
        out.append(("gamma", "gamma differs from the input's " + _diff(got, want)))
    model = (f"(BM on the Forney syndromes: L {exp.bm_len}, degree "
             f"{poly_degree(exp.bm_sigma)}, fail {int(exp.bm_fail)})")
    if exp.known:
        if fail:
            out.append(("fail", f"fail set for a correctable case {model}"))
        if sig_deg != exp.v:
            out.append(("sig_deg", f"sig_deg {sig_deg}, expected v = {exp.v}"))
    else:
        if fail != int(exp.bm_fail):
            out.append(("fail", f"fail {fail} {model}"))
    if fail:
        # No result to check; sig_deg is still the degree of what sigma holds when it fits.
        deg = poly_degree(sigma)
        if sig_deg <= t_max and deg >= 0 and sig_deg != deg:
            out.append(("sig_deg", f"sig_deg {sig_deg} is not the degree {deg} of sigma"))
        return out
    # A declared success: sigma must be the BM result up to its scale, and omega its evaluator
    # with the same scale.
    if sigma[0] == 0:
        out.append(("sigma", "sigma[0] = 0: no scale factor"))
        return out
    scale = sigma[0]
    inv = gf.inv(scale)
    nsig = [gf.mul(c, inv) for c in sigma]
    if pad_list(exp.bm_sigma, ns) != nsig or poly_degree(exp.bm_sigma) > t_max:
        out.append(("success_not_bm", f"fail = 0 with sigma/sigma[0] "
                    f"{_diff(nsig, pad_list(exp.bm_sigma, ns))} not the BM locator {model}"))
    if sig_deg != poly_degree(sigma):
        out.append(("sig_deg", f"sig_deg {sig_deg} is not the degree {poly_degree(sigma)} of "
                    f"sigma"))
    if 2 * sig_deg + e > nk:
        out.append(("fail_vs_deg", f"fail = 0 with 2*sig_deg+e = {2 * sig_deg + e} > n-k = "
                    f"{nk}"))
    ref = exp.sigma if exp.known else exp.bm_sigma
    want_sig = pad_list(ref, ns)
    if nsig != want_sig:
        what = "the error locator" if exp.known else "the BM locator"
        out.append(("sigma", f"sigma/sigma[0] is not {what}: " + _diff(nsig, want_sig)))
    want_om = exp.omega if exp.known else evaluator(prof, ref, exp.gamma, exp.synd)
    want_om = [gf.mul(c, scale) for c in pad_list(want_om, nk)] + [0] * (t2 - nk)
    if omega != want_om:
        out.append(("omega", "omega is not sigma[0] times the coefficients n-k.. of "
                    "sigma*Gamma*S: " + _diff(omega, want_om)))
    return out


def check_overflow(actual):
    """Mismatches of an overflow result: overflow = 1, sigma = 1, omega = 0, sig_deg = 0,
    fail = 0 (gamma and n_era not defined)."""
    out = []
    if actual["overflow"] != 1:
        out.append(("overflow", "overflow not passed on"))
    if actual["sigma"] != 1:
        out.append(("sigma", f"sigma {actual['sigma']:#x}, expected 1"))
    if actual["omega"] != 0:
        out.append(("omega", "omega not zero"))
    if actual["sig_deg"] != 0:
        out.append(("sig_deg", f"sig_deg {actual['sig_deg']}, expected 0"))
    if actual["fail"] != 0:
        out.append(("fail", "fail set on an overflow codeword"))
    return out


# ------------------------------------------------------------------ self-test
def _ribm(prof, qsyn, e, t_max):
    """A scratch inversionless RiBM of the errors' part (locator seeded with 1 above the
    evaluator cells), as the architecture chapter describes the solver: the reference the
    self-test runs the checks on. Returns sigma, omega, L (no cell limit: large array)."""
    gf = prof.gf
    nk = prof.nk
    rr = nk - e
    t2 = 2 * t_max
    ncell = t2 + 2 * rr + 2
    delta = [0] * (ncell + 1)
    for i in range(nk):
        delta[i] = qsyn[i]
    delta[t2 + rr] = 1
    theta = list(delta)
    gam = 1
    k = 0
    big_l = 0
    for r in range(rr):
        d0 = delta[0]
        new = [gf.mul(gam, delta[i + 1]) ^ gf.mul(d0, theta[i]) for i in range(ncell)] + [0]
        if d0 != 0 and k >= 0:
            theta = delta[1:] + [0]
            gam = d0
            k = -k - 1
            big_l = r + 1 - big_l
        else:
            k += 1
        delta = new
    sigma = delta[t2:t2 + rr + 1]
    omega = delta[:t2]
    return sigma, omega, big_l


def _pack_result(prof, t_max, sigma, gamma, omega, e, fail, overflow=0):
    from model.rs_model import pack_list
    ns = t_max + 1
    deg = poly_degree(sigma)
    return {"sigma": pack_list(pad_list(sigma, ns), SYM_W),
            "gamma": pack_list(pad_list(gamma, 2 * t_max + 1), SYM_W),
            "omega": pack_list(pad_list(omega, 2 * t_max), SYM_W),
            "sig_deg": deg if deg >= 0 else 0, "n_era": e, "fail": int(fail),
            "overflow": overflow}


def self_test(count=300, seed=5, log=print):
    """The checks on a scratch RiBM's results (must pass) and on wrong results (must fail)."""
    import random

    from model.rs_model import Profile, make_case, pack_list, use_galois
    use_galois(False)
    rng = random.Random(seed)
    t_max = 16
    profs = [Profile(8, 255, 239), Profile(10, 528, 514), Profile(8, 100, 80, 1),
             Profile(8, 63, 50), Profile(8, 255, 223, 120), Profile(10, 160, 130, 5, 3),
             Profile(8, 64, 33, 7, 5)]
    tally = {"ribm": Counter(), "errata": Counter(), "no_gamma": Counter(),
             "scale": Counter(), "false_ok": Counter()}
    runs = Counter()
    for c in range(count):
        prof = rng.choice(profs)
        gf = prof.gf
        e = rng.randrange(prof.punct, prof.nk + 1)
        free = prof.nk - e
        beyond = rng.random() < 0.4
        v = min(prof.n - e, free // 2 + 1 + rng.randrange(3)) if beyond else \
            rng.randrange(free // 2 + 1)
        case = make_case(prof, rng, v, e - prof.punct, check_decode=False,
                         erased_keep_prob=rng.choice([0.0, 0.25, 1.0]))
        exp = expect(prof, case.synd, case.gamma, e, case.err if case.decodable else None)
        g_in = pack_list(pad_list(case.gamma, 2 * t_max + 1), SYM_W)
        sig, om, big_l = _ribm(prof, exp.qsyn, e, t_max)
        deg = poly_degree(sig)
        rfail = deg != big_l or 2 * big_l + e > prof.nk
        if rfail:
            sig = sig[:t_max + 1]
        res = _pack_result(prof, t_max, sig, case.gamma, om, e, rfail)
        if rfail and deg > t_max:
            res["sig_deg"] = deg
        runs["ribm"] += 1
        for tag, _ in check_result(exp, res, t_max, g_in):
            tally["ribm"][tag] += 1
        if rfail:
            continue
        # The errata locator (the earlier contract) in place of sigma, with gamma right.
        lam = gf.poly_mul(sig, case.gamma)
        bad = dict(res, sigma=pack_list(pad_list(lam, t_max + 1), SYM_W),
                   sig_deg=poly_degree(lam))
        runs["errata"] += 1
        tally["errata"].update(tag for tag, _ in check_result(exp, bad, t_max, g_in))
        runs["no_gamma"] += 1
        tally["no_gamma"].update(tag for tag, _ in check_result(exp, dict(res, gamma=0),
                                                               t_max, g_in))
        s = gf.rand_nonzero(rng)
        if s != 1:
            wrong = dict(res, omega=pack_list(pad_list(gf.poly_scale(om, s), 2 * t_max), SYM_W))
            runs["scale"] += 1
            tally["scale"].update(tag for tag, _ in check_result(exp, wrong, t_max, g_in))
        if not exp.known and exp.bm_len > 0:
            # A success claimed with a locator one coefficient off.
            alt = list(sig) + [0]
            alt[1] ^= 1
            runs["false_ok"] += 1
            tally["false_ok"].update(tag for tag, _ in check_result(
                exp, dict(res, sigma=pack_list(pad_list(alt, t_max + 1), SYM_W)), t_max, g_in))
    ovf = check_overflow({"overflow": 1, "sigma": 1, "omega": 0, "sig_deg": 0, "fail": 0})
    log(f"reference RiBM: {runs['ribm']} results, mismatches {dict(tally['ribm'])}")
    for key in ("errata", "no_gamma", "scale", "false_ok"):
        log(f"{key}: {runs[key]} results, mismatches {dict(tally[key])}")
    log(f"overflow by the contract: {ovf}")
    ok = not tally["ribm"] and not ovf and tally["no_gamma"]["gamma"] == runs["no_gamma"] \
        and sum(tally["scale"].values()) > 0 and tally["errata"]["sigma"] > 0
    log("self-test " + ("passed" if ok else "FAILED"))
    return ok


if __name__ == "__main__":
    import sys
    sys.exit(0 if self_test() else 1)
