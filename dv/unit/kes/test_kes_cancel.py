"""ers_kes_bank: the degree correction of the solver chapter ("Degree and failure"). Inputs whose
last Berlekamp-Massey update cancels the leading coefficient of sigma: in the update
sigma_new = gamma*sigma + delta*x^k*B of the last iteration (iteration n-k-e-1) both terms have
the same degree T and their leading coefficients sum to zero, so deg(sigma_new) < T. The solver's
prediction from nonzero flags gives T; the bank must recompute the degree and the failure (one
cycle more, the "with a hazard" figure of the chapter's latency table).

Such inputs are rare at random (the cancellation has probability about 1/q), so they are built:
erasure positions at random (the punctured ones included), plain syndromes S_0..S_(n-k-2) at
random, a textbook Berlekamp-Massey recursion (written here, checked against kes_ref's) on the
errata syndromes Q_0..Q_(n-k-e-2); when the two terms of the last update have the same degree T
(and 2T+e <= n-k, so that the chapter's readout of sigma is not reached by the evaluator part),
S_(n-k-1) is solved for the discrepancy that cancels the top coefficient (Q_(n-k-e-1) is
S_(n-k-1) plus terms of the lower syndromes). The built input is checked again by the recursion
from scratch. A cancelled update always fails (deg(sigma) < T <= L): by the degree alone when
2L+e <= n-k (the prediction would claim a success), else also by the length.

Over every profile of every table (both fields, n-k up to 2*T_MAX, several e including 0): the
tie inputs one by one with no stalls (latency at most the chapter's "with a hazard" figure,
input handshake to result valid), then again in random order among random codewords (decodable,
beyond capacity, overflow) back to back with random stalls on both sides. Every result is
checked by the bench's checks (fail = the recursion's verdict, sig_deg = the degree of the
output sigma, gamma, n_era, ctx); for a tie input also sig_deg = the degree of the recursion's
final polynomial (the readout is clean: see above) and sigma[0] != 0.
"""

from collections import Counter
from types import SimpleNamespace

import pyuvm

from kes_base_test import KesBaseTest, chapter_latency
from kes_ref import BenchModelError, errata_syndromes, expect, massey
from model.rs_model import SYM_W, poly_degree, profile_sets, unpack_list

TIES_PER_PROFILE = {"enterprise": 4, "boot": 5}


class Bm:
    """Textbook Berlekamp-Massey (with inverses, connection polynomial started from 1):
    C_new = C - (d/b) x^shift B."""

    def __init__(self, gf, size):
        self.gf = gf
        self.conn = [1] + [0] * (size - 1)
        self.prev = list(self.conn)
        self.big_l = 0
        self.shift = 1
        self.last_d = 1

    def discrepancy(self, seq, i):
        d = seq[i]
        for j in range(1, self.big_l + 1):
            d ^= self.gf.mul(self.conn[j], seq[i - j])
        return d

    def step(self, seq, i):
        """One iteration on seq[i]; returns (d, swapped)."""
        gf = self.gf
        d = self.discrepancy(seq, i)
        if d == 0:
            self.shift += 1
            return d, False
        coef = gf.div(d, self.last_d)
        new = list(self.conn)
        for j in range(len(new) - self.shift):
            if self.prev[j]:
                new[j + self.shift] ^= gf.mul(coef, self.prev[j])
        swapped = 2 * self.big_l <= i
        if swapped:
            self.prev = self.conn
            self.big_l = i + 1 - self.big_l
            self.last_d = d
            self.shift = 1
        else:
            self.shift += 1
        self.conn = new
        return d, swapped

    def terms(self):
        """Degrees of the two terms of the next update: (deg C, shift + deg B)."""
        return poly_degree(self.conn), self.shift + poly_degree(self.prev)


def last_update(gf, qsyn, rr):
    """The last update of the recursion on qsyn[:rr]: dict with tie (d != 0 and both terms of
    degree top), top, deg (of the final polynomial), length L, swap (in the last iteration)."""
    bm = Bm(gf, rr + 1)
    for i in range(rr - 1):
        bm.step(qsyn, i)
    deg_a, deg_b = bm.terms()
    d, swapped = bm.step(qsyn, rr - 1)
    conn, big_l = massey(gf, qsyn[:rr])
    if conn != bm.conn or big_l != bm.big_l:
        raise BenchModelError("the two Berlekamp-Massey recursions disagree")
    return {"tie": d != 0 and deg_a == deg_b, "top": deg_a, "deg": poly_degree(bm.conn),
            "len": bm.big_l, "swap": swapped}


def build_tie(prof, e, rng, tries=200):
    """A solver input (plain syndromes, erasure locator, e) whose last update cancels sigma's
    top coefficient, or None."""
    gf = prof.gf
    nk = prof.nk
    rr = nk - e
    if rr < 2:
        return None
    era = list(range(prof.punct)) + rng.sample(range(prof.punct, prof.n), e - prof.punct)
    gamma = gf.poly_from_roots_inv(sorted(era))
    for _ in range(tries):
        synd = [rng.randrange(gf.size) for _ in range(nk - 1)] + [0]
        qsyn = errata_syndromes(prof, synd, gamma, e)
        bm = Bm(gf, rr + 1)
        for i in range(rr - 1):
            bm.step(qsyn, i)
        top, top_b = bm.terms()
        if top != top_b or 2 * top + e > nk:
            continue
        # Cancel: C_T - (d/b) B_(T-shift) = 0.
        want = gf.div(gf.mul(bm.last_d, bm.conn[top]), bm.prev[top - bm.shift])
        # Q_(rr-1) is coefficient nk-1 of Gamma*S: S_(nk-1) enters it with coefficient 1.
        synd[nk - 1] = want ^ bm.discrepancy(qsyn, rr - 1)
        exp = expect(prof, synd, gamma, e)
        info = last_update(gf, exp.qsyn, rr)
        if not info["tie"] or info["top"] != top or info["deg"] >= top:
            raise BenchModelError(f"{prof.name} e={e}: built input has no cancelling tie "
                                  f"({info})")
        return SimpleNamespace(prof=prof, synd=synd, gamma=gamma, n_era=e, era=era, err=[],
                               rx=None, cw=None, decodable=False, n_err=None, exp=exp,
                               info=info)
    return None


@pyuvm.test()
class KesCancelTest(KesBaseTest):
    async def body(self):
        rng = self.rng
        t_max = self.params.t_max
        per_prof = TIES_PER_PROFILE.get(self.params.config, 4)
        self.tie_kinds = Counter()
        found = 0
        sent = 0
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            ties = []
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                # e = the punctured count (0 on most profiles) first, then random e with
                # at least two iterations; an e without a tie input built is replaced.
                es = list(range(prof.punct, prof.nk - 1))
                got = 0
                for attempt in range(4 * per_prof):
                    if got == per_prof:
                        break
                    e = prof.punct if attempt == 0 else rng.choice(es)
                    tie = build_tie(prof, e, rng)
                    if tie is None:
                        self.logger.info(f"{prof.name} e={e}: no tie input built")
                        continue
                    ties.append((pi, tie))
                    got += 1
            found += len(ties)
            # One by one, no stalls: latency.
            self.src.stall = 0.0
            self.sink.ready_prob = 1.0
            self.latencies.clear()
            for pi, tie in ties:
                self.send_tie(tie, pi, f"isolated, table {set_name}")
                await self.drain()
            sent += len(ties)
            self.check_tie_latency(set_name)
            # Among other codewords, back to back, random stalls on both sides.
            self.src.stall = self.in_stall
            self.sink.ready_prob = self.out_ready
            items = [("tie", pi, tie) for pi, tie in ties]
            idx = self.prof.valid_indices()
            for _ in range(2 * len(ties)):
                items.append(("other", rng.choice(idx), None))
            rng.shuffle(items)
            for kind, pi, tie in items:
                prof = rows[pi]
                if kind == "tie":
                    self.send_tie(tie, pi, f"mixed, table {set_name}")
                    sent += 1
                elif rng.random() < 0.1:
                    self.send_overflow(prof, pi)
                else:
                    self.send_case(self.random_case(prof, beyond=rng.random() < 0.5), pi,
                                   desc=f"table {set_name}")
            await self.drain()
            self.latencies.clear()
        kinds = ", ".join(f"{k} {n}" for k, n in sorted(self.tie_kinds.items()))
        self.figure(f"kes N_SOLVERS={self.params.n_solvers} T_MAX={t_max}: {found} tie inputs "
                    f"built (last update cancels sigma's top), {sent} sent ({found} isolated, "
                    f"{sent - found} among other codewords with stalls); per input: {kinds}")
        if found < 20:
            self.engine.error(f"only {found} tie inputs built, at least 20 wanted")
        self.logger.info(f"checked {self.sb.matched} codewords")

    def send_tie(self, tie, pi, desc):
        """Queue a tie input with the bench's checks, and the tie's own: sig_deg = the degree of
        the recursion's final polynomial, sigma[0] != 0."""
        info = tie.info
        exp = tie.exp
        nk = tie.prof.nk
        e = tie.n_era
        by_degree = 2 * info["len"] + e <= nk
        self.send_case(tie, pi, desc=(f"tie: top {info['top']} cancels to degree "
                                      f"{info['deg']}, L {info['len']}, swap "
                                      f"{int(info['swap'])}, {desc}"))
        ctx = self.src.queue[-1]["ctx"]
        if not exp.bm_fail or poly_degree(exp.bm_sigma) != info["deg"]:
            raise BenchModelError(f"{tie.prof.name}: a cancelled update that does not fail")
        if "isolated" in desc:
            self.tie_kinds["fail by the degree alone (2L+e <= n-k)" if by_degree
                           else "fail by the length (2L+e > n-k)"] += 1
            self.tie_kinds["e = 0" if e == 0 else "e > 0"] += 1
            self.tie_kinds["GF(2^10)" if tie.prof.m == 10 else "GF(2^8)"] += 1
        deg = info["deg"]
        t_max = self.params.t_max

        def run(actual):
            sigma = unpack_list(actual["sigma"], SYM_W, t_max + 1)
            out = []
            if actual["sig_deg"] != deg:
                out.append(("tie_sig_deg", f"sig_deg {actual['sig_deg']}, the recursion's "
                            f"final degree is {deg} (tie at {info['top']})"))
            if sigma[0] == 0:
                out.append(("tie_sigma0", "sigma[0] = 0"))
            return out

        # One expectation per result: the bench's checks, then the tie's own.
        text, bench_check = self.sb.expected.pop()
        own_check = self._checker(ctx, run)
        self.sb.expect(text, lambda actual: bench_check(actual) + [
            p for p in own_check(actual) if not p.startswith("[ctx]")])

    def check_tie_latency(self, set_name):
        """Isolated tie inputs: latency at most the chapter's figure with a hazard."""
        over = []
        by = Counter()  # latency minus the table's figure without a hazard
        for nk, e, v, lat in self.latencies:
            limit = chapter_latency(nk, e, None)
            by[lat - chapter_latency(nk, e, 0)] += 1
            if lat > limit:
                over.append((nk, e, lat, limit))
        rows = ", ".join(f"{d:+d}: {n}" for d, n in sorted(by.items()))
        self.figure(f"kes N_SOLVERS={self.params.n_solvers} table {set_name}, isolated tie "
                    f"inputs: latency minus the table's figure without a hazard: {rows}; "
                    f"{len(over)} of {len(self.latencies)} over the figure with a hazard")
        if over:
            nk, e, lat, limit = over[0]
            self.engine.error(f"{len(over)} tie inputs slower than the solver chapter's table "
                              f"with a hazard (first: n-k {nk}, e {e}: {lat} cycles, "
                              f"table {limit})")
