"""Base test of the ers_csee bench: a source on the erasure flags of the decode stream
(era_flags: the codeword's beats, lane l of beat b position n+z-1-b*P-l, the erasure positions
flagged, pad lanes not valid), a source on the solver result (in: error locator sigma, erasure
locator gamma, high-order errata evaluator omega, sig_deg, n_era, fail, overflow), sinks on
the errata rows and the decisions with their own random ready, two in-order scoreboards and
latency bookkeeping.

Every codeword's flags go out before its solver result: the result is offered only from the
cycle after the handshake of the codeword's last flag beat, in the same codeword order. The
flags are consistent with gamma (the erasure positions are exactly gamma's roots, the punctured
positions among them); for an erasure overflow (gamma undefined) they flag more than n-k
positions. The flag source inserts random gaps between beats.

The decision is checked against the specification's rule computed in the bench from sigma, the
flagged erasure positions and the profile (unit.lib.decision_rule: roots of sigma at valid
positions i < n that are not erasures, equal to sig_deg, no overflow, no degree failure;
reason the first cause in the order overflow, degree failure, root count; n_err = sig_deg when
ok, else 0; n_era passes through); the model's chien_decision, which takes the erasures from
gamma, must agree with it (a disagreement is a bench error). Errata rows come from
chien_decision: rows 0..B-1 (last on B-1, context); when ok the values must be exact (zero in
the pad lanes and wherever neither locator has a root), by the ers_loc_if form
X^(-(fcr+n-k)) omega(X^-1) / psi_odd(X^-1). sigma and omega carry one random nonzero scale
factor per codeword, gamma none.

Ordering (ers_dec_if, ers_errata_if): decisions come in codeword order and rows in codeword
order, each checked by its own scoreboard; a decision may come before, between or after its
codeword's rows, and the bench accepts every one of these (the order seen is a figure).

Erasure-flag FIFO (the architecture's decision scan: deep enough for every codeword that holds
a buffer slot, so it never throttles the stream): in every test, a flag beat offered while at
most N_SLOTS codewords hold a slot, counting the beat's own codeword, must be taken. A codeword
is counted from its first flag beat until both its decision and its last errata row have been
taken (it holds its slot at least that long, its release needing both), so the count never
exceeds the slots such codewords would hold.

Skip tokens (ers_loc_if skip: a codeword decided by the rebuild unit; the architecture's
"Rebuild path"): every result the bench sends has skip = 0 unless a test sends a skip token
(send_skip): the codeword's flag beats, then a result with skip = 1 and a random payload, for
which no errata row and no decision may come (both scoreboards expect nothing for it, so any
output of it is out of order). For the flag FIFO's capacity check a skip token holds its slot
until the decision of the next codeword the bench sends after it has been taken (its flags
are consumed in stream order before that decision is formed).
"""

from model.rs_model import (SYM_W, SolverResult, chien_decision, make_case, pack_list,
                            poly_at_positions, poly_degree, unpack_list)
from unit.lib.decision_rule import decide
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource

# The unit chapter's timing: in handshake to errata row b valid b+4 cycles, with the unit empty
# and both outputs ready.
ROW_LATENCY = 4


def dec_budget(beats):
    """The bench's reading of the architecture's latency budget for the decision of an idle
    unit, from the in handshake to the decision offered: start values one cycle after the
    solver result, ceil(B/2) pair rows, the decision two cycles after the last pair row, so
    ceil(B/2)+3 cycles (RS(255,239) at P = 16, B = 16: result at 23, decision by 34, 11
    cycles). The same form is used for every profile and for the boot configuration."""
    return -(-beats // 2) + 3


class FlagMonitor:
    """The erasure-flag FIFO's capacity check (see the module text): an agent that samples
    before the sinks, so a codeword completed in a cycle still counts in that cycle."""

    def __init__(self, test):
        self.test = test
        self.offered = 0
        self.refused = 0
        self.refused_in_capacity = 0

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        test = self.test
        src = test.flags_src
        if test.engine.in_reset or not src.valid or src.cur is None:
            return
        self.offered += 1
        if int(src.h_ready.value):
            return
        self.refused += 1
        ctx = src.cur["ctx"]
        count = len(test.holding) + (0 if ctx in test.holding else 1)
        if count <= test.n_slots:
            self.refused_in_capacity += 1
            if self.refused_in_capacity <= 8:
                test.engine.error(f"cycle {cycle}: era_flags not ready for beat "
                                  f"{src.cur['_beat']} of ctx {ctx:#x} with {count} codewords "
                                  f"holding slots (N_SLOTS {test.n_slots})")


class CseeBaseTest(UnitTestBase):
    in_stall = 0.3
    flags_stall = 0.2
    errata_ready = 0.7
    dec_ready = 0.7

    def build_env(self):
        eng = self.engine
        self.n_slots = int(self.dut.par_n_slots.value)
        self.has_era_flags = int(self.dut.par_has_era_flags.value) == 1
        self.prof = ProfTable(eng, self.params)
        self.flag_mon = eng.add_agent(FlagMonitor(self))
        self.flags_src = VrSource(eng, "era_flags", "flags_valid", "flags_ready",
                                  {"sym": "flags_sym", "era": "flags_era",
                                   "lane_vld": "flags_lane_vld", "sof": "flags_sof",
                                   "eof": "flags_eof", "ctx": "flags_ctx"},
                                  stall=self.flags_stall)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"sigma": "in_sigma", "gamma": "in_gamma", "omega": "in_omega",
                             "sig_deg": "in_sig_deg", "n_era": "in_n_era", "fail": "in_fail",
                             "overflow": "in_overflow", "skip": "in_skip", "ctx": "in_ctx"},
                            stall=self.in_stall)
        self.err_sink = VrSink(eng, "errata", "errata_valid", "errata_ready",
                               {"row": "errata_row", "val": "errata_val", "last": "errata_last",
                                "ctx": "errata_ctx"}, ready_prob=self.errata_ready)
        self.dec_sink = VrSink(eng, "dec", "dec_valid", "dec_ready",
                               {"ok": "dec_ok", "reason": "dec_reason", "n_err": "dec_n_err",
                                "n_era": "dec_n_era", "ctx": "dec_ctx"},
                               ready_prob=self.dec_ready)
        self.sb_rows = OrderedScoreboard("csee_rows", self)
        self.sb_dec = OrderedScoreboard("csee_dec", self)
        self.scoreboards += [self.sb_rows, self.sb_dec]
        self.err_sink.on_recv.append(self.sb_rows.receive)
        self.dec_sink.on_recv.append(self.sb_dec.receive)
        self.flags_src.on_fire.append(self._on_flag)
        self.src.on_fire.append(self._on_in)
        self.err_sink.on_recv.append(self._on_row)
        self.dec_sink.on_recv.append(self._on_dec)
        # A result waits for its codeword's last flag beat; a test may add a gate of its own.
        self.in_gate = None
        self.src.gate = self._in_allowed
        eng.watch_registered("in_ready", "errata_valid", "dec_valid", "flags_ready")
        self.flags_done = set()  # ctx whose last flag beat was taken
        self.holding = {}  # ctx -> [decision taken, last row taken], from its first flag beat
        self.in_cycle = {}
        self.row_valid = {}  # ctx -> first-valid cycle of each row
        self.row_taken = {}  # ctx -> (row 0 taken, last row taken)
        self.dec_seen = {}  # ctx -> (decision first valid, taken)
        self.case_beats = {}
        self.lat = []  # (B, in->row b first valid list, in->dec first valid)
        self.order = {"before": 0, "between": 0, "after": 0}
        self.stats = {"ok": 0, "unc": 0}
        self.reasons = {}
        self.skips_queued = []  # skip tokens sent since the last codeword with output
        self.skips_ahead = {}  # decision ctx -> the skip tokens sent just before it
        self.skips_sent = 0

    def _in_allowed(self, item):
        if item["ctx"] not in self.flags_done:
            return False
        return self.in_gate is None or self.in_gate(item)

    def _on_flag(self, cycle, item):
        ctx = item["ctx"]
        if item["sof"]:
            self.holding[ctx] = [False, False]
        if item["eof"]:
            self.flags_done.add(ctx)

    def _on_in(self, cycle, item):
        self.in_cycle[item["ctx"]] = cycle
        self.flags_done.discard(item["ctx"])

    def _release(self, ctx, which):
        state = self.holding.get(ctx)
        if state is not None:
            state[which] = True
            if all(state):
                del self.holding[ctx]

    def _on_row(self, item):
        ctx = item["ctx"]
        self.row_valid.setdefault(ctx, []).append(item["_first_valid"])
        if item["row"] == 0 or ctx not in self.row_taken:
            self.row_taken[ctx] = (item["_cycle"], None)
        if item["last"]:
            self.row_taken[ctx] = (self.row_taken[ctx][0], item["_cycle"])
            self._release(ctx, 1)
            self._codeword_done(ctx)

    def _on_dec(self, item):
        ctx = item["ctx"]
        self.dec_seen[ctx] = (item["_first_valid"], item["_cycle"])
        for skip_ctx in self.skips_ahead.pop(ctx, []):
            self.holding.pop(skip_ctx, None)
        self._release(ctx, 0)
        self._codeword_done(ctx)

    def _codeword_done(self, ctx):
        """Once both the decision and the last row of a codeword are in: the order seen and
        the latencies."""
        rows = self.row_taken.get(ctx)
        dec = self.dec_seen.get(ctx)
        if dec is None or rows is None or rows[1] is None:
            return
        del self.row_taken[ctx]
        del self.dec_seen[ctx]
        if dec[1] < rows[0]:
            self.order["before"] += 1
        elif dec[1] <= rows[1]:
            self.order["between"] += 1
        else:
            self.order["after"] += 1
        valid = self.row_valid.pop(ctx, [])
        if ctx in self.in_cycle and ctx in self.case_beats:
            t_in = self.in_cycle.pop(ctx)
            self.lat.append((self.case_beats.pop(ctx), [r - t_in for r in valid],
                             dec[0] - t_in))

    def flush_all(self):
        self.src.flush()
        self.flags_src.flush()
        self.sb_rows.flush()
        self.sb_dec.flush()
        for d in (self.in_cycle, self.row_valid, self.row_taken, self.dec_seen,
                  self.case_beats, self.holding, self.flags_done, self.skips_ahead):
            d.clear()
        self.skips_queued = []

    def require_era_flags(self):
        """Fail the test when the unit has no erasure-flag port (a check that cannot run)."""
        if not self.has_era_flags:
            self.engine.error("the unit has no era_flags port: the erasure-flag FIFO cannot "
                              "be tested")
        return self.has_era_flags

    # -------------------------------------------------------------- stimulus
    def send(self, prof, prof_idx, sigma, gamma, omega, sig_deg, n_era, fail=0, overflow=0,
             desc="", scale=None, erasures=None):
        """Queue one codeword: its erasure flags, then its solver result. sigma and omega are
        multiplied by one random nonzero factor (the interface allows it) unless scale is
        given; gamma is sent as it is. Without overflow and degree failure the result must be
        one a solver can give: sig_deg the degree of sigma, 2*sig_deg + n_era <= n-k,
        gamma[0] = 1 of degree n_era (a stimulus error otherwise). erasures: the flagged
        positions; by default gamma's roots among the valid positions (which must be n_era
        of them), or with overflow n_era random valid positions (all when n_era >= n), the
        punctured ones among them."""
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
        erasures = self.flag_positions(prof, gamma, n_era, overflow, erasures)
        exp = chien_decision(prof, p, sigma, gamma, omega, sig_deg, n_era, fail, overflow)
        want = decide(prof, sigma, sig_deg, erasures, fail, overflow)
        if (want.ok, want.reason, want.n_err) != (exp.ok, exp.reason, exp.n_err) or \
                (not overflow and list(want.roots) != exp.roots):
            raise AssertionError(f"bench: the decision rule on the flags ({want}) and the "
                                 f"model's chien_decision on gamma (ok {exp.ok}, reason "
                                 f"{exp.reason}, roots {exp.roots[:8]}) disagree "
                                 f"({prof.name} {desc})")
        ctx = self.next_ctx(prof_idx)
        want_ctx, check_fields = self.dec_expectation(prof, ctx)
        self.skips_ahead[want_ctx] = self.skips_queued
        self.skips_queued = []
        self.queue_flags(prof, ctx, erasures)
        self.src.put({"sigma": pack_list(sigma, SYM_W), "gamma": pack_list(gamma, SYM_W),
                      "omega": pack_list(omega, SYM_W), "sig_deg": sig_deg, "n_era": n_era,
                      "fail": fail, "overflow": overflow, "skip": 0, "ctx": ctx})
        self.case_beats[ctx] = prof.beats(p)
        self.stats["ok" if want.ok else "unc"] += 1
        self.reasons[want.reason] = self.reasons.get(want.reason, 0) + 1
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} sig_deg={sig_deg} n_era={n_era} "
                f"fail={fail} overflow={overflow} errors={list(want.roots[:8])} "
                f"erasures={sorted(erasures)[:8]} {desc}")
        nbeats = prof.beats(p)
        for b in range(nbeats):
            row_want = exp.rows[b]

            def check_row(actual, b=b, row_want=row_want):
                out = []
                if actual["row"] != b:
                    out.append(f"row {actual['row']}, expected {b}")
                if actual["last"] != int(b == nbeats - 1):
                    out.append(f"last {actual['last']} on row {b} of {nbeats}")
                if actual["ctx"] != ctx:
                    out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
                if exp.ok:
                    got = unpack_list(actual["val"], SYM_W, p)
                    bad = [lane for lane in range(p) if got[lane] != row_want[lane]]
                    if bad:
                        lane = bad[0]
                        out.append(f"row {b} lane {lane} (position "
                                   f"{prof.position(p, b, lane)}): value {got[lane]:#x}, "
                                   f"expected {row_want[lane]:#x} ({len(bad)} lanes differ)")
                return out

            self.sb_rows.expect(f"{text} row {b}", check_row)

        def check_dec(actual):
            out = []
            if actual["ctx"] != want_ctx:
                out.append(f"ctx {actual['ctx']:#x}, expected {want_ctx:#x}")
            if not check_fields:
                return out
            if actual["ok"] != int(want.ok):
                out.append(f"ok {actual['ok']}, expected {int(want.ok)}")
            if actual["reason"] != want.reason:
                out.append(f"reason {actual['reason']}, expected {want.reason}")
            if actual["n_era"] != n_era:
                out.append(f"n_era {actual['n_era']}, expected {n_era}")
            if actual["n_err"] != want.n_err:
                out.append(f"n_err {actual['n_err']}, expected {want.n_err}")
            return out

        self.sb_dec.expect(text, check_dec)
        return exp

    def send_skip(self, prof, prof_idx, erasures=None, desc="skip token"):
        """Queue a skip token: the codeword's flag beats (erasures: the flagged positions, by
        default the punctured ones and a random set of others, from none to all), then a
        result with skip = 1 and a random payload (sigma, gamma, omega, counts, fail,
        overflow), which the unit must ignore. Nothing is expected on either output."""
        rng = self.rng
        t_max = self.params.t_max
        gf = prof.gf
        if erasures is None:
            free = list(range(prof.punct, prof.n))
            erasures = list(range(prof.punct)) + rng.sample(free, rng.randrange(len(free) + 1))
        erasures = sorted(set(erasures))
        if any(not 0 <= i < prof.n for i in erasures) or \
                not set(range(prof.punct)) <= set(erasures):
            raise ValueError("stimulus: skip token flags outside the valid positions or "
                             "without the punctured ones")
        ctx = self.next_ctx(prof_idx)
        self.queue_flags(prof, ctx, erasures)
        cnt_w = self.src.widths["sig_deg"]
        self.src.put({
            "sigma": pack_list([rng.randrange(gf.size) for _ in range(t_max + 1)], SYM_W),
            "gamma": pack_list([rng.randrange(gf.size) for _ in range(2 * t_max + 1)], SYM_W),
            "omega": pack_list([rng.randrange(gf.size) for _ in range(2 * t_max)], SYM_W),
            "sig_deg": rng.getrandbits(cnt_w), "n_era": rng.getrandbits(cnt_w),
            "fail": rng.getrandbits(1), "overflow": rng.getrandbits(1), "skip": 1, "ctx": ctx,
            "_desc": f"{prof.name} profile {prof_idx} ctx {ctx:#x} {desc}"})
        self.skips_queued.append(ctx)
        self.skips_sent += 1
        return ctx

    def dec_expectation(self, prof, ctx):
        """The context the codeword's decision must carry, and whether its ok, reason and
        counts are checked: the codeword's own context, all checked. A test that makes the
        unit discard a codeword (a flag entry failing its parity check) overrides it."""
        return ctx, True

    def flag_positions(self, prof, gamma, n_era, overflow, erasures):
        """The erasure positions to flag (see send)."""
        n = prof.n
        if erasures is not None:
            era = sorted(set(erasures))
        elif overflow:
            count = min(n_era, n)
            free = list(range(prof.punct, n))
            era = list(range(prof.punct)) + self.rng.sample(free, max(0, count - prof.punct))
            era = sorted(era)
        else:
            vals = poly_at_positions(prof, gamma, range(n))
            era = [i for i in range(n) if vals[i] == 0]
        if any(not 0 <= i < n for i in era) or not set(range(prof.punct)) <= set(era):
            raise ValueError("stimulus: flagged erasures outside the valid positions or "
                             "without the punctured ones")
        if not overflow and len(era) != n_era:
            raise ValueError(f"stimulus: {len(era)} flagged erasures, n_era {n_era}")
        return era

    def queue_flags(self, prof, ctx, erasures):
        """The codeword's beats on era_flags: lane l of beat b holds position n+z-1-b*P-l;
        pad lanes not valid (symbol 0, no flag); symbols random (the unit does not use them)."""
        p = self.params.p
        era = set(erasures)
        gf = prof.gf
        nbeats = prof.beats(p)
        for b in range(nbeats):
            sym, flag, vld = [], 0, 0
            for lane in range(p):
                i = prof.position(p, b, lane)
                if i >= prof.n:
                    sym.append(0)
                    continue
                vld |= 1 << lane
                sym.append(0 if i < prof.punct else self.rng.randrange(gf.size))
                if i in era:
                    flag |= 1 << lane
            self.flags_src.put({"sym": pack_list(sym, SYM_W), "era": flag, "lane_vld": vld,
                                "sof": int(b == 0), "eof": int(b == nbeats - 1), "ctx": ctx,
                                "_beat": b})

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

    def send_overflow(self, prof, prof_idx, fail=0, desc="erasure overflow", all_flags=False):
        """An erasure overflow as the solver hands it on: sigma = 1, omega = 0, sig_deg 0,
        gamma undefined (random here), n_era the saturated count above n-k; the flags mark
        n_era random valid positions (all of them with all_flags or when n_era >= n)."""
        rng = self.rng
        gf = prof.gf
        gamma = [rng.randrange(gf.size) for _ in range(2 * self.params.t_max + 1)]
        n_era = rng.randrange(prof.nk + 1, 64)
        era = range(prof.n) if all_flags else None
        return self.send(prof, prof_idx, [1], gamma, [0] * prof.nk, 0, n_era, fail=fail,
                         overflow=1, desc=desc, erasures=era)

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
        mon = self.flag_mon
        self.figure(f"csee P={self.params.p} {type(self).__name__}: decision before / between "
                    f"/ after its rows: {self.order['before']} / {self.order['between']} / "
                    f"{self.order['after']}; era_flags beats offered {mon.offered}, refused "
                    f"in {mon.refused} cycles, {mon.refused_in_capacity} of them with at most "
                    f"N_SLOTS = {self.n_slots} codewords holding slots")

    def check_latency(self, label):
        """Isolated codewords with both outputs ready: row b valid b+4 cycles after the in
        handshake (the unit chapter), the decision offered at most ceil(B/2)+3 cycles after it
        (dec_budget); a difference fails. Figures per B."""
        if not self.lat:
            self.engine.error(f"{label}: no latency measured")
            return
        by = {}
        for beats, rows, dec in self.lat:
            want = [b + ROW_LATENCY for b in range(beats)]
            if rows != want:
                bad = [b for b in range(min(beats, len(rows))) if rows[b] != want[b]]
                self.engine.error(f"{label}: B={beats}: in->row latencies {rows[:4]}.. "
                                  f"(first differing row {bad[:1]}; specified b+{ROW_LATENCY})")
            if dec > dec_budget(beats):
                self.engine.error(f"{label}: B={beats}: in->decision {dec} cycles, budget "
                                  f"{dec_budget(beats)} (ceil(B/2)+3)")
            by.setdefault(beats, []).append((rows[0] if rows else -1, dec))
        parts = []
        for beats, v in sorted(by.items()):
            first = [x[0] for x in v]
            dec = [x[1] for x in v]
            parts.append(f"B={beats}: in->row 0 {min(first)}..{max(first)}, in->decision "
                         f"{min(dec)}..{max(dec)} (budget {dec_budget(beats)})")
        self.figure(f"csee P={self.params.p} {label}: " + "; ".join(parts))

    def check_phase(self):
        self.report_stats()
        super().check_phase()
