"""Base test of the ers_csee bench: a source on the solver result (in: error locator sigma,
erasure locator gamma, high-order errata evaluator omega, sig_deg, n_era, fail, overflow),
sinks on the errata rows and the decisions with their own random ready, two in-order
scoreboards and latency bookkeeping.

Expected values come from the model's chien_decision (rs_model) only: an error where
sigma(X^-1) = 0, an erasure where gamma(X^-1) = 0; the roots of sigma that are not erasures
counted over the valid positions (pad lanes never, punctured positions yes); ok = no
overflow, no degree failure and that count == sig_deg; reason the first cause (overflow,
degree failure, root count); n_err = sig_deg when ok, else 0; n_era passes through; errata
values by the ers_loc_if form X^(-(fcr+n-k)) omega(X^-1) / psi_odd(X^-1). Every codeword gets
rows 0..B-1 (last on B-1, context) and one decision; when ok the rows' values must be exact
(zero in the pad lanes and wherever neither locator has a root). sigma and omega carry one
random nonzero scale factor per codeword, gamma none.

In every test a decision must first be offered in a cycle after the one in which its
codeword's last errata row was taken.
"""

from model.rs_model import (SYM_W, SolverResult, chien_decision, make_case, pack_list,
                            poly_degree, unpack_list)
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource

# The unit's timing (its specification): in handshake to errata row b valid b+4 cycles, to
# the decision B+4 cycles, with the unit empty and both outputs ready.
ROW_LATENCY = 4
DEC_AFTER_LAST_ROW = 1


class CseeBaseTest(UnitTestBase):
    in_stall = 0.3
    errata_ready = 0.7
    dec_ready = 0.7

    def build_env(self):
        eng = self.engine
        self.prof = ProfTable(eng, self.params)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"sigma": "in_sigma", "gamma": "in_gamma", "omega": "in_omega",
                             "sig_deg": "in_sig_deg", "n_era": "in_n_era", "fail": "in_fail",
                             "overflow": "in_overflow", "ctx": "in_ctx"}, stall=self.in_stall)
        self.err_sink = VrSink(eng, "errata", "errata_valid", "errata_ready",
                               {"row": "errata_row", "val": "errata_val", "last": "errata_last",
                                "ctx": "errata_ctx"}, ready_prob=self.errata_ready)
        self.dec_sink = VrSink(eng, "dec", "dec_valid", "dec_ready",
                               {"ok": "dec_ok", "reason": "dec_reason", "n_err": "dec_n_err",
                                "n_era": "dec_n_era", "ctx": "dec_ctx"},
                               ready_prob=self.dec_ready)
        self.sb_rows = OrderedScoreboard("csee_rows", self)
        self.sb_dec = OrderedScoreboard("csee_dec", self)
        # Decision offered only after its codeword's last errata row was taken.
        self.order_errors = OrderedScoreboard("csee_dec_order", self)
        self.scoreboards += [self.order_errors, self.sb_rows, self.sb_dec]
        # The sinks sample in this order in a cycle: rows before the decision.
        self.err_sink.on_recv.append(self.sb_rows.receive)
        self.dec_sink.on_recv.append(self.sb_dec.receive)
        self.src.on_fire.append(self._on_in)
        self.err_sink.on_recv.append(self._on_row)
        self.dec_sink.on_recv.append(self._on_dec)
        eng.watch_registered("in_ready", "errata_valid", "dec_valid")
        self.in_cycle = {}
        self.row_valid = {}  # ctx -> first-valid cycle of each row
        self.last_row = {}  # ctx -> (first valid, taken) of its last row
        self.case_beats = {}
        self.lat = []  # (B, in->row b first valid list, last row->dec, in->dec)
        self.stats = {"ok": 0, "unc": 0}
        self.reasons = {}

    def _on_in(self, cycle, item):
        self.in_cycle[item["ctx"]] = cycle

    def _on_row(self, item):
        ctx = item["ctx"]
        self.row_valid.setdefault(ctx, []).append(item["_first_valid"])
        if item["last"]:
            self.last_row[ctx] = (item["_first_valid"], item["_cycle"])

    def _on_dec(self, item):
        ctx = item["ctx"]
        last = self.last_row.pop(ctx, None)
        if last is None:
            self.order_errors.error(f"decision for ctx {ctx:#x} taken at cycle "
                                    f"{item['_cycle']} before its last errata row")
            return
        if item["_first_valid"] <= last[1]:
            self.order_errors.error(f"decision for ctx {ctx:#x} offered at cycle "
                                    f"{item['_first_valid']}, not after its last errata row "
                                    f"was taken (cycle {last[1]})")
        rows = self.row_valid.pop(ctx, [])
        if ctx in self.in_cycle and ctx in self.case_beats:
            t_in = self.in_cycle.pop(ctx)
            self.lat.append((self.case_beats.pop(ctx), [r - t_in for r in rows],
                             item["_first_valid"] - last[0], item["_first_valid"] - t_in))

    def flush_all(self):
        self.src.flush()
        self.sb_rows.flush()
        self.sb_dec.flush()
        for d in (self.in_cycle, self.row_valid, self.last_row, self.case_beats):
            d.clear()

    # -------------------------------------------------------------- stimulus
    def send(self, prof, prof_idx, sigma, gamma, omega, sig_deg, n_era, fail=0, overflow=0,
             desc="", scale=None):
        """Queue one solver result. sigma and omega are multiplied by one random nonzero
        factor (the interface allows it) unless scale is given; gamma is sent as it is.
        Without overflow and degree failure the result must be one a solver can give:
        sig_deg the degree of sigma, 2*sig_deg + n_era <= n-k, gamma[0] = 1 of degree
        n_era (a stimulus error otherwise)."""
        p = self.params.p
        t_max = self.params.t_max
        t2 = 2 * t_max
        gf = prof.gf
        if scale is None:
            scale = gf.rand_nonzero(self.rng)
        sigma = [gf.mul(c, scale) for c in sigma]
        omega = [gf.mul(c, scale) for c in omega]
        if len(sigma) > t_max + 1 or poly_degree(sigma) > sig_deg:
            raise ValueError(f"stimulus: sigma of degree {poly_degree(sigma)} (sig_deg "
                             f"{sig_deg}) does not fit the interface")
        if len(gamma) > t2 + 1 or len(omega) > prof.nk:
            raise ValueError("stimulus: gamma or omega longer than the interface")
        if not overflow:
            if gamma[0] != 1 or poly_degree(gamma) != n_era or n_era > prof.nk:
                raise ValueError("stimulus: gamma is not an erasure locator of degree n_era")
            if not fail and (poly_degree(sigma) != sig_deg or
                             2 * sig_deg + n_era > prof.nk or sig_deg > t_max):
                raise ValueError("stimulus: a result without degree failure out of its limits")
        sigma = sigma + [0] * (t_max + 1 - len(sigma))
        gamma = list(gamma) + [0] * (t2 + 1 - len(gamma))
        omega = omega + [0] * (t2 - len(omega))
        exp = chien_decision(prof, p, sigma, gamma, omega, sig_deg, n_era, fail, overflow)
        ctx = self.next_ctx(prof_idx)
        self.src.put({"sigma": pack_list(sigma, SYM_W), "gamma": pack_list(gamma, SYM_W),
                      "omega": pack_list(omega, SYM_W), "sig_deg": sig_deg, "n_era": n_era,
                      "fail": fail, "overflow": overflow, "ctx": ctx})
        self.case_beats[ctx] = prof.beats(p)
        self.stats["ok" if exp.ok else "unc"] += 1
        self.reasons[exp.reason] = self.reasons.get(exp.reason, 0) + 1
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} sig_deg={sig_deg} n_era={n_era} "
                f"fail={fail} overflow={overflow} errors={exp.roots[:8]} "
                f"erasures={exp.era_roots[:8]} {desc}")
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
            if actual["n_era"] != n_era:
                out.append(f"n_era {actual['n_era']}, expected {n_era}")
            if actual["n_err"] != exp.n_err:
                out.append(f"n_err {actual['n_err']}, expected {exp.n_err}")
            return out

        self.sb_dec.expect(text, check_dec)
        return exp

    def send_loc(self, prof, prof_idx, loc, desc="", fail=None):
        """A SolverResult of the model (its own scale times the bench's random one). A sigma
        longer than the interface holds (only past the radius, where the solver flags its
        degree failure) is cut to T_MAX+1 coefficients with fail set."""
        t_max = self.params.t_max
        sigma, sig_deg = list(loc.sigma), loc.sig_deg
        fail = loc.fail if fail is None else fail
        if len(sigma) > t_max + 1:
            if not fail:
                raise ValueError("model: a sigma above T_MAX without degree failure")
            sigma = sigma[:t_max + 1]
            sig_deg = poly_degree(sigma)
        return self.send(prof, prof_idx, sigma, loc.gamma, loc.omega, sig_deg, loc.n_era,
                         fail=fail, overflow=loc.overflow, desc=desc)

    def send_case(self, case, prof_idx, desc=""):
        """A decodable DecodeCase: the solver result of its known errata; the rows must give
        exactly the errata values received ^ transmitted (zero at erasures of correct
        symbols)."""
        exp = self.send_loc(case.prof, prof_idx, case.loc_result(),
                            desc=f"v={case.n_err} e={case.n_era} {desc}")
        if not exp.ok or exp.values != case.errata_values() or exp.n_err != case.n_err:
            raise AssertionError(f"model: decodable case not corrected by chien_decision "
                                 f"({case.prof.name})")
        return exp

    def send_beyond(self, case, prof_idx, desc=""):
        """A word past the radius through the model's solver (Berlekamp-Massey on the errata
        syndromes, degree failure by the specification's rule): a wrong sigma that fails the
        flags or the root count, or miscorrects into another codeword."""
        return self.send_loc(case.prof, prof_idx, case.loc_result(),
                             desc=f"beyond capacity v={case.n_err} e={case.n_era} {desc}")

    def send_overflow(self, prof, prof_idx, fail=0, desc="erasure overflow"):
        """An erasure overflow as the solver hands it on: sigma = 1, omega = 0, sig_deg 0,
        gamma undefined (random here), n_era the saturated count above n-k."""
        rng = self.rng
        gf = prof.gf
        gamma = [rng.randrange(gf.size) for _ in range(2 * self.params.t_max + 1)]
        n_era = rng.randrange(prof.nk + 1, 64)
        return self.send(prof, prof_idx, [1], gamma, [0] * prof.nk, 0, n_era, fail=fail,
                         overflow=1, desc=desc)

    def random_decodable(self, prof, keep=0.25):
        rng = self.rng
        e = rng.randrange(prof.punct, prof.nk + 1)
        v = rng.randrange(0, (prof.nk - e) // 2 + 1)
        return make_case(prof, rng, v, e - prof.punct, check_decode=rng.random() < 0.2,
                         erased_keep_prob=keep)

    def random_beyond(self, prof):
        rng = self.rng
        e = rng.randrange(prof.punct, prof.nk + 1)
        v = min(prof.n - e, (prof.nk - e) // 2 + 1 + rng.randrange(0, 4))
        return make_case(prof, rng, v, e - prof.punct, check_decode=False)

    def loc_with_fail(self, case):
        """The solver result of a decodable word with the degree failure flag set."""
        loc = case.loc_result()
        return SolverResult(sigma=loc.sigma, gamma=loc.gamma, omega=loc.omega,
                            sig_deg=loc.sig_deg, n_era=loc.n_era, fail=1, overflow=0)

    def report_stats(self):
        self.logger.info(f"checked {self.sb_dec.matched} codewords ({self.stats}, reasons "
                         f"{dict(sorted(self.reasons.items()))})")

    def check_latency(self, label):
        """Isolated codewords with both outputs ready: row b valid b+4 cycles after the in
        handshake, the decision B+4 (one cycle after the last row); a difference fails."""
        if not self.lat:
            self.engine.error(f"{label}: no latency measured")
            return
        by = {}
        for beats, rows, dec, total in self.lat:
            want = [b + ROW_LATENCY for b in range(beats)]
            if rows != want or total != beats + ROW_LATENCY or dec != DEC_AFTER_LAST_ROW:
                bad = [b for b in range(min(beats, len(rows))) if rows[b] != want[b]]
                self.engine.error(f"{label}: B={beats}: in->row latencies {rows[:4]}.. "
                                  f"(first differing row {bad[:1]}), in->decision {total} "
                                  f"(specified {beats + ROW_LATENCY}), last row->decision "
                                  f"{dec} (specified {DEC_AFTER_LAST_ROW})")
            by.setdefault(beats, []).append((rows[0] if rows else -1, dec, total))
        parts = []
        for beats, v in sorted(by.items()):
            first = [x[0] for x in v]
            dec = [x[1] for x in v]
            total = [x[2] for x in v]
            parts.append(f"B={beats}: in->row 0 {min(first)}..{max(first)}, last row->"
                         f"decision {min(dec)}..{max(dec)}, in->decision "
                         f"{min(total)}..{max(total)} (specified {beats + ROW_LATENCY})")
        self.figure(f"csee P={self.params.p} {label}: " + "; ".join(parts))
