"""Base test of the ers_kes_bank bench: a source on the solver input, a sink on the result, an
in-order scoreboard (the bank collects results in its dispatch rotation) and latency
bookkeeping (input handshake to result valid).

Decodable cases (2v+e <= n-k): lambda and omega are compared with the model's errata locator
and high-order evaluator after normalizing by lambda[0] (the one common scale factor the
interface allows); lam_deg = e+v, fail = 0, n_era and the context pass through.
Beyond capacity (2v+e > n-k, e <= n-k): the verdict is that of the Berlekamp-Massey
recursion, which the specification names: the BM length L+e is the linear complexity of the
Forney syndromes, unique for the input, and when 2L+e <= n-k the shortest recursion is unique
up to scale. So fail must equal the model BM's degree-failure rule (degree differs from L+e,
or 2L+e > n-k); lam_deg is the degree of the output lambda; when fail = 0, lambda[0] != 0,
2*lam_deg - e <= n-k, lambda/lambda[0] equals the model BM's normalized locator and omega is
the high-order evaluator of the lambda that was output. Context, n_era and overflow = 0 as
always. (A scratch comparison of the solver chapter's RiBM recursion with the model's
textbook BM on 12,000 random inputs found no difference in L, fail or the normalized locator.)
Overflow: overflow = 1 and the context pass through, and (the solver chapter) lambda = 1,
omega = 0, lam_deg = 0, fail = 0.
"""

from model.rs_model import (SYM_W, berlekamp_massey, high_order_evaluator, make_case, pack_list,
                            pad_list, poly_degree, unpack_list)
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource


def kes_budget(nk, e):
    """The architecture's latency budget of the solver stage: n-k cycles from the input
    handshake to the result valid, for every e."""
    return nk


def chapter_latency(nk, e, v):
    """The solver chapter's latency table (input handshake to the first cycle of out.valid):
    e = 0: n-k (the first iteration in the load cycle, n-k-1 more, the last one straight into
    the output register); e > 0: max((n-k)-e, 1) + 1; one cycle more at most when the degree
    needs the correction cycle, which the chapter allows only for 2v+e >= n-k (v None: beyond
    capacity)."""
    base = nk if e == 0 else max(nk - e, 1) + 1
    if v is None or 2 * v + e >= nk:
        return base + 1
    return base


def errata_syndromes(prof, synd, gamma, e):
    """The solver input of the interface: coefficients e..e+(n-k)-1 of Gamma(x)*S(x), e the
    erasure count, from the model's field arithmetic."""
    prod = prof.gf.poly_mul(list(synd), list(gamma))
    return pad_list(prod[e:], prof.nk)


class KesBaseTest(UnitTestBase):
    in_stall = 0.3
    out_ready = 0.7

    def build_env(self):
        eng = self.engine
        self.prof = ProfTable(eng, self.params)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"tsyn": "in_tsyn", "gamma": "in_gamma", "n_era": "in_n_era",
                             "overflow": "in_overflow", "ctx": "in_ctx"}, stall=self.in_stall)
        self.sink = VrSink(eng, "out", "out_valid", "out_ready",
                           {"lambda": "out_lambda", "omega": "out_omega",
                            "lam_deg": "out_lam_deg", "n_era": "out_n_era", "fail": "out_fail",
                            "overflow": "out_overflow", "ctx": "out_ctx"},
                           ready_prob=self.out_ready)
        self.sb = OrderedScoreboard("kes_sb", self)
        self.scoreboards.append(self.sb)
        self.sink.on_recv.append(self.sb.receive)
        self.src.on_fire.append(self._on_in)
        self.sink.on_recv.append(self._on_out)
        eng.watch_registered("in_ready", "out_valid")
        self.in_cycle = {}
        self.case_info = {}
        self.latencies = []  # (nk, e, v or None, cycles)
        self.notes = []

    def _on_in(self, cycle, item):
        self.in_cycle[item["ctx"]] = cycle

    def _on_out(self, item):
        ctx = item["ctx"]
        if ctx in self.in_cycle and ctx in self.case_info:
            nk, e, v = self.case_info.pop(ctx)
            self.latencies.append((nk, e, v, item["_first_valid"] - self.in_cycle.pop(ctx)))

    def note(self, text):
        if len(self.notes) < 20:
            self.logger.info("NOTE " + text)
        self.notes.append(text)

    def flush_all(self):
        self.src.flush()
        self.sb.flush()
        self.in_cycle.clear()
        self.case_info.clear()

    def send_case(self, case, prof_idx, desc="", offer_at=None):
        """Queue the solver input of a DecodeCase (e <= n-k) and its checks. offer_at: the
        first cycle the input may be offered (a source gate of the test reads it)."""
        t2 = 2 * self.params.t_max
        nc = t2 + 1
        prof = case.prof
        gf = prof.gf
        nk = prof.nk
        e = case.n_era
        ctx = self.next_ctx(prof_idx)
        gamma = pad_list(list(case.gamma), e + 1)
        qsyn = errata_syndromes(prof, case.synd, gamma, e)
        item = {"tsyn": pack_list(qsyn + [0] * (t2 - nk), SYM_W),
                "gamma": pack_list(list(case.gamma) + [0] * (nc - len(case.gamma)), SYM_W),
                "n_era": e, "overflow": 0, "ctx": ctx}
        if offer_at is not None:
            item["_offer_at"] = offer_at
        self.src.put(item)
        self.case_info[ctx] = (nk, e, case.n_err if case.decodable else None)
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} v={case.n_err} e={e} "
                f"err={case.err[:8]} era={case.era[:8]} {desc}")
        synd = case.synd

        def common(actual):
            out = []
            if actual["ctx"] != ctx:
                out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
            if actual["overflow"] != 0:
                out.append("overflow set")
            if actual["n_era"] != e:
                out.append(f"n_era {actual['n_era']}, expected {e}")
            return out

        if case.decodable:
            exp_lam = list(case.lam) + [0] * (nc - len(case.lam))
            exp_omega = list(case.omega) + [0] * (t2 - nk)
            exp_deg = e + case.n_err

            def check(actual):
                out = common(actual)
                lam = unpack_list(actual["lambda"], SYM_W, nc)
                omega = unpack_list(actual["omega"], SYM_W, t2)
                if actual["fail"]:
                    out.append("fail set for a decodable case")
                if actual["lam_deg"] != exp_deg:
                    out.append(f"lam_deg {actual['lam_deg']}, expected {exp_deg}")
                if lam[0] == 0:
                    out.append("lambda[0] = 0: no scale factor to normalize by")
                    return out
                inv = gf.inv(lam[0])
                nlam = [gf.mul(c, inv) for c in lam]
                nomega = [gf.mul(c, inv) for c in omega]
                bad = [j for j in range(nc) if nlam[j] != exp_lam[j]]
                if bad:
                    out.append(f"lambda/lambda[0] differs at {bad[:8]}: got "
                               f"{[hex(nlam[j]) for j in bad[:4]]} expected "
                               f"{[hex(exp_lam[j]) for j in bad[:4]]}")
                bad = [j for j in range(t2) if nomega[j] != exp_omega[j]]
                if bad:
                    out.append(f"omega/lambda[0] differs at {bad[:8]}: got "
                               f"{[hex(nomega[j]) for j in bad[:4]]} expected "
                               f"{[hex(exp_omega[j]) for j in bad[:4]]}")
                return out
        else:
            lam_bm, big_l = berlekamp_massey(prof, synd, case.gamma, e)
            bm_deg = poly_degree(lam_bm)
            bm_fail = bm_deg != big_l or 2 * big_l - e > nk

            def check(actual):
                out = common(actual)
                lam = unpack_list(actual["lambda"], SYM_W, nc)
                omega = unpack_list(actual["omega"], SYM_W, t2)
                deg = poly_degree(lam)
                model = f"(model BM: L {big_l}, degree {bm_deg}, fail {int(bm_fail)})"
                if actual["fail"] != int(bm_fail):
                    out.append(f"fail {actual['fail']} {model}")
                if deg >= 0 and actual["lam_deg"] != deg:
                    out.append(f"lam_deg {actual['lam_deg']} is not the degree {deg} of lambda")
                if actual["fail"] or bm_fail:
                    return out
                if lam[0] == 0:
                    out.append("fail = 0 and lambda[0] = 0")
                    return out
                if 2 * actual["lam_deg"] - e > nk:
                    out.append(f"fail = 0 with lam_deg {actual['lam_deg']}, e {e}: 2*lam_deg-e "
                               f"= {2 * actual['lam_deg'] - e} > n-k = {nk} {model}")
                want = high_order_evaluator(prof, lam[:nk + 1], synd) + [0] * (t2 - nk)
                bad = [j for j in range(t2) if omega[j] != want[j]]
                if bad:
                    out.append(f"omega is not the high-order evaluator of the output lambda "
                               f"(differs at {bad[:8]})")
                inv = gf.inv(lam[0])
                ref = gf.inv(lam_bm[0])
                if [gf.mul(c, inv) for c in lam] != \
                        pad_list([gf.mul(c, ref) for c in lam_bm], nc):
                    out.append(f"lambda/lambda[0] differs from the model BM's {model}")
                return out

        self.sb.expect(text, check)

    def send_overflow(self, prof, prof_idx, desc="overflow"):
        t2 = 2 * self.params.t_max
        rng = self.rng
        ctx = self.next_ctx(prof_idx)
        self.src.put({"tsyn": rng.getrandbits(t2 * SYM_W),
                      "gamma": rng.getrandbits((t2 + 1) * SYM_W),
                      "n_era": rng.getrandbits(6), "overflow": 1, "ctx": ctx})
        text = f"{prof.name} profile {prof_idx} ctx {ctx:#x} {desc}"

        def check(actual):
            out = []
            if actual["ctx"] != ctx:
                out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
            if actual["overflow"] != 1:
                out.append("overflow not passed on")
            # The solver chapter ("Degree failure"): an overflow codeword leaves with
            # lambda = 1, omega = 0, lam_deg = 0 and fail = 0.
            if actual["lambda"] != 1:
                out.append(f"lambda {actual['lambda']:#x}, expected 1")
            if actual["omega"] != 0:
                out.append("omega not zero")
            if actual["lam_deg"] != 0:
                out.append(f"lam_deg {actual['lam_deg']}, expected 0")
            if actual["fail"] != 0:
                out.append("fail set on an overflow codeword")
            return out

        self.sb.expect(text, check)

    def random_case(self, prof, beyond=False):
        rng = self.rng
        e = rng.randrange(prof.punct, prof.nk + 1)
        if beyond:
            extra = (prof.nk - e) // 2 + 1
            v = min(prof.n - e, extra + (rng.randrange(0, 6) if rng.random() < 0.5 else 0))
        else:
            v = rng.randrange(0, (prof.nk - e) // 2 + 1)
        return make_case(prof, rng, v, e - prof.punct,
                         check_decode=not beyond and rng.random() < 0.25)

    def report_latency(self, label):
        """Per n-k: the range of (latency - n-k) over the codewords measured, and how many
        exceed the budget and the solver chapter's latency table."""
        if not self.latencies:
            return
        by = {}
        for nk, e, v, lat in self.latencies:
            by.setdefault(nk, []).append(lat - kes_budget(nk, e))
        over = sum(1 for nk, e, v, lat in self.latencies if lat > kes_budget(nk, e))
        over_ch = [(nk, e, v, lat) for nk, e, v, lat in self.latencies
                   if lat > chapter_latency(nk, e, v)]
        rows = ", ".join(f"n-k={nk}: {min(d):+d}..{max(d):+d}" for nk, d in sorted(by.items()))
        text = (f"kes N_SOLVERS={self.params.n_solvers} {label}: input -> result valid minus "
                f"n-k: {rows}; {over} of {len(self.latencies)} over n-k, "
                f"{len(over_ch)} over the solver chapter's table")
        if over_ch:
            nk, e, v, lat = over_ch[0]
            text += (f" (first: n-k {nk}, e {e}, v {v}: {lat} cycles, table "
                     f"{chapter_latency(nk, e, v)})")
        self.figure(text)
        if over_ch:
            self.engine.error(f"{len(over_ch)} codewords slower than the solver chapter's "
                              f"latency table")

    def report_latency_per_e(self, label):
        """Isolated latency per erasure count (input handshake to result valid)."""
        by = {}
        for nk, e, v, lat in self.latencies:
            by.setdefault((nk, e), set()).add(lat)
        rows = ", ".join(f"n-k={nk} e={e}: {'/'.join(str(x) for x in sorted(lats))}"
                         for (nk, e), lats in sorted(by.items()))
        self.figure(f"kes N_SOLVERS={self.params.n_solvers} {label}, latency in cycles per e: "
                    f"{rows}")

    def report_notes(self):
        if self.notes:
            self.figure(f"kes: {len(self.notes)} informational differences from the model BM "
                        f"on beyond-capacity cases (first: {self.notes[0]})")
