"""Base test of the ers_csee bench: a source on the solver result (in), sinks on the errata
rows and the decisions with their own random ready, two in-order scoreboards and latency
bookkeeping.

Expected values come from the model's chien_decision (rs_model): roots counted over the valid
positions only, ok = no overflow, no degree failure and roots == lam_deg, reason by the first
cause (overflow, degree failure, root count), error values by the ers_loc_if evaluator form.
Every codeword gets rows 0..B-1 (last on B-1, context) and one decision; when ok the rows'
values must be exact, n_err = lam_deg - n_era (roots that were not erasures) and n_era passes
through. The rule that a decision is not taken before its codeword's last errata row is
checked where check_dec_order is set (its own test, test_csee_dec_order).
"""

from model.rs_model import (SYM_W, berlekamp_massey,
                            chien_decision, high_order_evaluator, make_case, pack_list,
                            poly_degree, unpack_list)
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource

# Architecture budget: Chien start 1 cycle after the solver, B rows, decision 3 cycles after
# the last row: in handshake -> decision valid B+4 cycles; last row -> decision 3 cycles.
DEC_AFTER_LAST_ROW = 3


class CseeBaseTest(UnitTestBase):
    check_dec_order = False
    in_stall = 0.3
    errata_ready = 0.7
    dec_ready = 0.7

    def build_env(self):
        eng = self.engine
        self.prof = ProfTable(eng, self.params)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"lambda": "in_lambda", "omega": "in_omega", "lam_deg": "in_lam_deg",
                             "n_era": "in_n_era", "fail": "in_fail", "overflow": "in_overflow",
                             "ctx": "in_ctx"}, stall=self.in_stall)
        self.err_sink = VrSink(eng, "errata", "errata_valid", "errata_ready",
                               {"row": "errata_row", "val": "errata_val", "last": "errata_last",
                                "ctx": "errata_ctx"}, ready_prob=self.errata_ready)
        self.dec_sink = VrSink(eng, "dec", "dec_valid", "dec_ready",
                               {"ok": "dec_ok", "reason": "dec_reason", "n_err": "dec_n_err",
                                "n_era": "dec_n_era", "ctx": "dec_ctx"},
                               ready_prob=self.dec_ready)
        self.sb_rows = OrderedScoreboard("csee_rows", self)
        self.sb_dec = OrderedScoreboard("csee_dec", self)
        # Decision after its codeword's last errata row (ers_dec_if, ers_errata_if).
        self.order_errors = OrderedScoreboard("csee_dec_order", self)
        if self.check_dec_order:
            self.scoreboards.append(self.order_errors)
        self.scoreboards += [self.sb_rows, self.sb_dec]
        self.err_sink.on_recv.append(self.sb_rows.receive)
        self.dec_sink.on_recv.append(self.sb_dec.receive)
        self.src.on_fire.append(self._on_in)
        self.err_sink.on_recv.append(self._on_row)
        self.dec_sink.on_recv.append(self._on_dec)
        eng.watch_registered("in_ready", "errata_valid", "dec_valid")
        self.in_cycle = {}
        self.first_row = {}
        self.last_row = {}
        self.case_beats = {}
        self.lat = []  # (B, in->first row, last row->dec, in->dec)
        self.stats = {"ok": 0, "unc": 0}

    def _on_in(self, cycle, item):
        self.in_cycle[item["ctx"]] = cycle

    def _on_row(self, item):
        ctx = item["ctx"]
        self.first_row.setdefault(ctx, item["_first_valid"])
        if item["last"]:
            self.last_row[ctx] = (item["_first_valid"], item["_cycle"])

    def _on_dec(self, item):
        ctx = item["ctx"]
        last = self.last_row.pop(ctx, None)
        if last is None:
            self.order_errors.error(f"decision for ctx {ctx:#x} taken at cycle "
                                    f"{item['_cycle']} before its last errata row")
            return
        if item["_cycle"] < last[1]:
            self.order_errors.error(f"decision for ctx {ctx:#x} taken at cycle "
                                    f"{item['_cycle']}, before its last errata row "
                                    f"(cycle {last[1]})")
        if ctx in self.in_cycle and ctx in self.case_beats:
            t_in = self.in_cycle.pop(ctx)
            self.lat.append((self.case_beats.pop(ctx), self.first_row.pop(ctx) - t_in,
                             item["_first_valid"] - last[0], item["_first_valid"] - t_in))

    def flush_all(self):
        self.src.flush()
        self.sb_rows.flush()
        self.sb_dec.flush()
        for d in (self.in_cycle, self.first_row, self.last_row, self.case_beats):
            d.clear()

    # -------------------------------------------------------------- stimulus
    def send(self, prof, prof_idx, lam, omega, lam_deg, n_era, fail=0, overflow=0, desc="",
             scale=None):
        """Queue one solver result; lam and omega are scaled by one random nonzero factor
        (the interface allows it) unless scale is given."""
        p = self.params.p
        t2 = 2 * self.params.t_max
        nc = t2 + 1
        gf = prof.gf
        if scale is None:
            scale = gf.rand_nonzero(self.rng)
        lam = [gf.mul(c, scale) for c in lam] + [0] * (nc - len(lam))
        omega = [gf.mul(c, scale) for c in omega] + [0] * (t2 - len(omega))
        exp = chien_decision(prof, p, lam[:prof.nk + 1], omega[:prof.nk], lam_deg, n_era, fail,
                             overflow)
        ctx = self.next_ctx(prof_idx)
        self.src.put({"lambda": pack_list(lam, SYM_W), "omega": pack_list(omega, SYM_W),
                      "lam_deg": lam_deg, "n_era": n_era, "fail": fail, "overflow": overflow,
                      "ctx": ctx})
        self.case_beats[ctx] = prof.beats(p)
        self.stats["ok" if exp.ok else "unc"] += 1
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} lam_deg={lam_deg} n_era={n_era} "
                f"fail={fail} overflow={overflow} roots={exp.roots[:8]} {desc}")
        nbeats = prof.beats(p)
        for b in range(nbeats):
            want = exp.rows[b]

            def check_row(actual, b=b, want=want):
                out = []
                if actual["row"] != b:
                    out.append(f"row {actual['row']}, expected {b}")
                if actual["last"] != int(b == nbeats - 1):
                    out.append(f"last {actual['last']} on row {b} of {nbeats}")
                if actual["ctx"] != ctx:
                    out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
                if exp.ok:
                    got = unpack_list(actual["val"], SYM_W, p)
                    bad = [lane for lane in range(p) if got[lane] != want[lane]]
                    if bad:
                        lane = bad[0]
                        out.append(f"row {b} lane {lane} (position "
                                   f"{prof.position(p, b, lane)}): value {got[lane]:#x}, "
                                   f"expected {want[lane]:#x} ({len(bad)} lanes differ)")
                return out

            self.sb_rows.expect(f"{text} row {b}", check_row)

        def check_dec(actual):
            out = []
            if actual["ctx"] != ctx:
                out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
            if actual["ok"] != int(exp.ok):
                out.append(f"ok {actual['ok']}, expected {int(exp.ok)}")
            if actual["reason"] != exp.reason:
                out.append(f"reason {actual['reason']}, expected {exp.reason}")
            if not overflow and actual["n_era"] != n_era:
                out.append(f"n_era {actual['n_era']}, expected {n_era}")
            if exp.ok and actual["n_err"] != exp.n_err:
                out.append(f"n_err {actual['n_err']}, expected {exp.n_err}")
            return out

        self.sb_dec.expect(text, check_dec)
        return exp

    def send_case(self, case, prof_idx, desc=""):
        """A decodable DecodeCase: the model's errata locator and evaluator; the rows must give
        exactly the errata values received ^ transmitted."""
        exp = self.send(case.prof, prof_idx, case.lam, case.omega, case.n_era + case.n_err,
                        case.n_era, desc=f"v={case.n_err} e={case.n_era} {desc}")
        if not exp.ok or exp.values != {i: v for i, v in case.errata_values().items()}:
            raise AssertionError(f"model: decodable case not corrected by chien_decision "
                                 f"({case.prof.name})")

    def send_beyond(self, case, prof_idx, desc=""):
        """A beyond-capacity case through the model's Berlekamp-Massey: what a solver would
        hand on (degree failure flagged by the specification's rule)."""
        prof = case.prof
        lam, big_l = berlekamp_massey(prof, case.synd, case.gamma, case.n_era)
        deg = poly_degree(lam)
        fail = int(deg != big_l or 2 * big_l - case.n_era > prof.nk)
        omega = high_order_evaluator(prof, lam, case.synd)
        return self.send(prof, prof_idx, lam, omega, deg, case.n_era, fail=fail,
                         desc=f"beyond capacity v={case.n_err} e={case.n_era} {desc}")

    def random_decodable(self, prof):
        rng = self.rng
        e = rng.randrange(prof.punct, prof.nk + 1)
        v = rng.randrange(0, (prof.nk - e) // 2 + 1)
        return make_case(prof, rng, v, e - prof.punct, check_decode=rng.random() < 0.2)

    def random_beyond(self, prof):
        rng = self.rng
        e = rng.randrange(prof.punct, prof.nk + 1)
        v = min(prof.n - e, (prof.nk - e) // 2 + 1 + rng.randrange(0, 4))
        return make_case(prof, rng, v, e - prof.punct, check_decode=False)

    def report_latency(self, label):
        if not self.lat:
            return
        by = {}
        for beats, first, dec, total in self.lat:
            by.setdefault(beats, []).append((first, dec, total))
        parts = []
        for beats, v in sorted(by.items()):
            first = [x[0] for x in v]
            dec = [x[1] for x in v]
            total = [x[2] for x in v]
            over = "within" if max(total) <= beats + 4 and max(dec) <= DEC_AFTER_LAST_ROW \
                else "OVER"
            parts.append(f"B={beats}: in->first row {min(first)}..{max(first)}, last row->"
                         f"decision {min(dec)}..{max(dec)} (budget {DEC_AFTER_LAST_ROW}), "
                         f"in->decision {min(total)}..{max(total)} (budget {beats + 4}) {over}")
        self.figure(f"csee P={self.params.p} {label}: " + "; ".join(parts))
