"""Base test of the ers_kes_bank bench: a source on the solver input, a sink on the result, an
in-order scoreboard (the bank collects results in its dispatch rotation) and latency
bookkeeping (input handshake to result valid).

The result contract is the one of ers_loc_if (checks in kes_ref.py): for every non-overflow
codeword gamma leaves exactly as it came in, n_era = e and the context pass through.
Correctable cases (2v+e <= n-k, error positions known): sigma/sigma[0] is the error locator of
the v errors alone (erasures, also those on correct symbols, are only in Gamma), zero above v;
omega/sigma[0] holds the coefficients n-k.. of sigma*Gamma*S (zero from n-k on); sig_deg = v,
fail = 0. Other cases (beyond capacity, or given by their errata syndromes): fail is the
verdict of an independent Berlekamp-Massey recursion on the Forney syndromes Q_0..Q_(n-k-e-1)
(deg != L or 2L+e > n-k); with fail = 0, sigma/sigma[0] is that recursion's locator, omega its
evaluator with the same scale, sig_deg its degree. A success (fail = 0, no overflow) with a
sigma that is not the recursion's locator is counted as its own kind for every codeword.
Overflow: overflow = 1, sigma = 1, omega = 0, sig_deg = 0, fail = 0 and the context pass.
skip (ers_kes_if, ers_loc_if): every input the bench sends has skip = 0 unless a test sends a
skip token (send_skip); every result must carry the skip of its input (kind "skip"). A skip
token's other result fields are not defined by the interfaces and are not checked.

Decision (kind "decision"): for every result, the decision the Chien search's decision scan
would take from it, by the specification's rule computed in the bench (unit.lib.decision_rule:
the roots of the output sigma at valid positions i < n that are not erasures, the erasure
positions being those the codeword's flags carry, equal to sig_deg, no overflow, no degree
failure), against the decodability of the injected pattern: a word with 2v+e <= n-k must be
decided ok with n_err = v and its roots exactly the v error positions; another word (beyond
capacity, or given by its errata syndromes) must get the decision the same rule takes on the
model's solver result (solver_from_syndromes: ok, reason, n_err and, when ok, the roots); an
overflow UNC_ERASURE_OVF. A beyond-capacity word decided ok is a miscorrection: the received
word corrected by the result's errata values (the ers_loc_if form) must then be a codeword.
The decisions are counted per outcome in the figure.

Mismatches are counted per kind (sigma, gamma, omega, sig_deg, fail, success_not_bm,
decision, ...) and reported as a figure at the end of each test.
"""

from collections import Counter

from kes_ref import check_overflow, check_result, expect
from model.rs_model import (SYM_W, UNC_ERASURE_OVF, errata_value, make_case, pack_list,
                            pad_list, solver_from_syndromes, syndromes, unpack_list)
from unit.lib.decision_rule import REASON_NAMES, decide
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


class KesBaseTest(UnitTestBase):
    in_stall = 0.3
    out_ready = 0.7

    def build_env(self):
        eng = self.engine
        self.prof = ProfTable(eng, self.params)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"tsyn": "in_tsyn", "gamma": "in_gamma", "n_era": "in_n_era",
                             "overflow": "in_overflow", "skip": "in_skip", "ctx": "in_ctx"},
                            stall=self.in_stall)
        self.sink = VrSink(eng, "out", "out_valid", "out_ready",
                           {"sigma": "out_sigma", "gamma": "out_gamma", "omega": "out_omega",
                            "sig_deg": "out_sig_deg", "n_era": "out_n_era", "fail": "out_fail",
                            "overflow": "out_overflow", "skip": "out_skip", "ctx": "out_ctx"},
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
        self.kinds = Counter()  # mismatches per kind
        self.sent_kinds = Counter()  # codewords sent per kind of case
        self.verdicts = Counter()  # BM verdicts of the cases without known errors
        self.decisions = Counter()  # decisions taken on the results, per outcome

    def _on_in(self, cycle, item):
        self.in_cycle[item["ctx"]] = cycle

    def _on_out(self, item):
        ctx = item["ctx"]
        if ctx in self.in_cycle and ctx in self.case_info:
            nk, e, v = self.case_info.pop(ctx)
            self.latencies.append((nk, e, v, item["_first_valid"] - self.in_cycle.pop(ctx)))

    def flush_all(self):
        self.src.flush()
        self.sb.flush()
        self.in_cycle.clear()
        self.case_info.clear()

    def _checker(self, ctx, run, skip=0):
        """A scoreboard check: the context and skip, then run(actual) -> [(kind, text)];
        mismatches are counted per kind."""

        def check(actual):
            found = []
            if actual["ctx"] != ctx:
                found.append(("ctx", f"ctx {actual['ctx']:#x}, expected {ctx:#x}"))
            if actual["skip"] != skip:
                found.append(("skip", f"skip {actual['skip']}, expected {skip}"))
            found += run(actual)
            self.kinds.update({kind for kind, _ in found})
            return [f"[{kind}] {text}" for kind, text in found]

        return check

    def send_case(self, case, prof_idx, desc="", offer_at=None):
        """Queue the solver input of a DecodeCase (e <= n-k) and its checks. offer_at: the
        first cycle the input may be offered (a source gate of the test reads it)."""
        t2 = 2 * self.params.t_max
        nc = t2 + 1
        prof = case.prof
        nk = prof.nk
        e = case.n_era
        ctx = self.next_ctx(prof_idx)
        exp = expect(prof, case.synd, case.gamma, e, case.err if case.decodable else None)
        gamma_in = pack_list(pad_list(exp.gamma, nc), SYM_W)
        item = {"tsyn": pack_list(exp.qsyn + [0] * (t2 - nk), SYM_W), "gamma": gamma_in,
                "n_era": e, "overflow": 0, "skip": 0, "ctx": ctx}
        if offer_at is not None:
            item["_offer_at"] = offer_at
        self.src.put(item)
        self.case_info[ctx] = (nk, e, case.n_err if case.decodable else None)
        if exp.known:
            self.sent_kinds["correctable"] += 1
        else:
            self.sent_kinds["beyond capacity or given by Q"] += 1
            self.verdicts["BM fail" if exp.bm_fail else "BM success"] += 1
        kept = sum(1 for i in case.era if case.rx is not None and case.cw is not None
                   and i >= prof.punct and case.rx[i] == case.cw[i])
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} v={case.n_err} e={e} "
                f"({kept} erased symbols correct) err={case.err[:8]} era={case.era[:8]} "
                f"BM L={exp.bm_len} fail={int(exp.bm_fail)} {desc}")
        t_max = self.params.t_max
        self.sb.expect(text, self._checker(
            ctx, lambda actual: check_result(exp, actual, t_max, gamma_in)
            + self.check_decision(case, actual)))

    def check_decision(self, case, actual):
        """The decision on a non-overflow result against the decodability of the case (see
        the module text): a list of (kind, text)."""
        prof = case.prof
        t_max = self.params.t_max
        era = sorted(case.era)
        sigma = unpack_list(actual["sigma"], SYM_W, t_max + 1)
        got = decide(prof, sigma, actual["sig_deg"], era, actual["fail"], actual["overflow"])
        out = []
        if case.decodable:
            err = tuple(sorted(case.err))
            if not got.ok or got.n_err != len(err) or got.roots != err:
                out.append(("decision", f"decision on the result: ok {int(got.ok)} reason "
                            f"{got.reason} n_err {got.n_err} roots {list(got.roots[:8])}; the "
                            f"word is correctable (2v+e = {2 * len(err) + len(era)} <= n-k "
                            f"{prof.nk}): ok, n_err {len(err)}, errors {list(err[:8])}"))
                self.decisions["correctable word not corrected"] += 1
            else:
                self.decisions["correctable, ok"] += 1
            return out
        res = solver_from_syndromes(prof, case.synd, era)
        want = decide(prof, res.sigma[:t_max + 1], res.sig_deg, era, res.fail, res.overflow)
        same = (got.ok, got.reason, got.n_err) == (want.ok, want.reason, want.n_err) and \
            (not want.ok or got.roots == want.roots)
        if not same:
            out.append(("decision", f"decision on the result: ok {int(got.ok)} reason "
                        f"{got.reason} n_err {got.n_err} roots {list(got.roots[:8])}; on the "
                        f"model's solver result: ok {int(want.ok)} reason {want.reason} "
                        f"n_err {want.n_err} roots {list(want.roots[:8])}"))
        if not got.ok:
            self.decisions[f"beyond capacity, {REASON_NAMES[got.reason]}"] += 1
            return out
        self.decisions["beyond capacity, ok (miscorrection)"] += 1
        if case.rx is not None:
            gamma = unpack_list(actual["gamma"], SYM_W, 2 * t_max + 1)
            omega = unpack_list(actual["omega"], SYM_W, 2 * t_max)
            word = list(case.rx)
            for i in set(got.roots) | set(era):
                val = errata_value(prof, sigma, gamma, omega, i)
                if val is None:
                    out.append(("decision", f"miscorrection: no errata value at {i}"))
                    return out
                word[i] ^= val
            if any(syndromes(prof, word)):
                out.append(("decision", "decided ok beyond capacity, but the corrected word "
                            "is not a codeword"))
        return out

    def send_overflow(self, prof, prof_idx, desc="overflow"):
        t2 = 2 * self.params.t_max
        rng = self.rng
        ctx = self.next_ctx(prof_idx)
        self.src.put({"tsyn": rng.getrandbits(t2 * SYM_W),
                      "gamma": rng.getrandbits((t2 + 1) * SYM_W),
                      "n_era": rng.getrandbits(6), "overflow": 1, "skip": 0, "ctx": ctx})
        self.sent_kinds["overflow"] += 1
        text = f"{prof.name} profile {prof_idx} ctx {ctx:#x} {desc}"
        self.sb.expect(text, self._checker(
            ctx, lambda actual: check_overflow(actual) + self._overflow_decision(prof, actual)))

    def _overflow_decision(self, prof, actual):
        sigma = unpack_list(actual["sigma"], SYM_W, self.params.t_max + 1)
        got = decide(prof, sigma, actual["sig_deg"], range(prof.n), actual["fail"],
                     actual["overflow"])
        self.decisions[f"overflow, {REASON_NAMES.get(got.reason, got.reason)}"] += 1
        if got.reason != UNC_ERASURE_OVF:
            return [("decision", f"decision on an overflow result: reason {got.reason}")]
        return []

    def send_skip(self, prof, prof_idx, desc="skip token", offer_at=None):
        """A skip token (ers_kes_if: a codeword decided by the rebuild unit): skip = 1 with a
        random payload (errata syndromes, erasure locator, count and overflow flag), which the
        bank must ignore. Its result must come in order with its context and skip = 1."""
        t2 = 2 * self.params.t_max
        rng = self.rng
        ctx = self.next_ctx(prof_idx)
        item = {"tsyn": rng.getrandbits(t2 * SYM_W), "gamma": rng.getrandbits((t2 + 1) * SYM_W),
                "n_era": rng.getrandbits(6), "overflow": rng.getrandbits(1), "skip": 1,
                "ctx": ctx}
        if offer_at is not None:
            item["_offer_at"] = offer_at
        self.src.put(item)
        self.sent_kinds["skip"] += 1
        text = f"{prof.name} profile {prof_idx} ctx {ctx:#x} {desc}"
        self.sb.expect(text, self._checker(ctx, lambda actual: [], skip=1))
        return ctx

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

    def report_checks(self):
        """Figure: codewords sent per kind, the BM verdicts, mismatches per kind."""
        sent = ", ".join(f"{k} {n}" for k, n in sorted(self.sent_kinds.items()))
        verdicts = ", ".join(f"{k} {n}" for k, n in sorted(self.verdicts.items()))
        kinds = ", ".join(f"{k} {n}" for k, n in sorted(self.kinds.items())) or "none"
        decisions = ", ".join(f"{k} {n}" for k, n in sorted(self.decisions.items()))
        self.figure(f"kes: {self.sb.matched} results matched; sent: {sent}; verdicts of the "
                    f"cases without known errors: {verdicts or 'none'}; decisions on the "
                    f"results: {decisions or 'none'}; codewords with mismatches per kind: "
                    f"{kinds}")

    def check_phase(self):
        self.report_checks()
        super().check_phase()
