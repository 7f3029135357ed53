"""Base test of the ers_era bench: agents on the decode stream (in), the syndromes (synd) and
the solver input (out), an in-order scoreboard and latency bookkeeping.

Expected values (ers_kes_if): overflow = e > n-k; when not overflow, n_era = e, gamma = the
erasure locator prod(1 - X_j x) exactly (gamma[0] = 1, zero above e) and tsyn = the
coefficients e..e+(n-k)-1 of the full product S(x)*Gamma(x) exactly (zero at and above n-k),
from the model's field arithmetic. On overflow only the flag and the context are specified.
The syndromes of a codeword are offered no earlier than the syndrome computer can
deliver them: SYN_LATENCY cycles after the cycle of its last beat, plus synd_delay.
"""

from model.rs_model import SYM_W, frame, make_case, pack_list, pad_list, unpack_list
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource


def errata_syndromes(prof, synd, gamma, e):
    """Coefficients e..e+(n-k)-1 of the full product S(x)*Gamma(x) (the solver input)."""
    prod = prof.gf.poly_mul(list(synd), list(gamma))
    return pad_list(prod[e:], prof.nk)


# Architecture latency budget: erasure pass-through (e = 0) 1 cycle after the syndromes.
ERA_BUDGET = 1
# ers_syn: the last beat accepted in cycle c gives the syndromes in cycle c+2.
SYN_LATENCY = 2


class EraBaseTest(UnitTestBase):
    in_stall = 0.3
    synd_stall = 0.3
    out_ready = 0.7
    synd_delay = 0

    def build_env(self):
        eng = self.engine
        self.prof = ProfTable(eng, self.params)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"sym": "in_sym", "era": "in_era", "lane_vld": "in_lane_vld",
                             "sof": "in_sof", "eof": "in_eof", "ctx": "in_ctx"},
                            stall=self.in_stall)
        self.synd = VrSource(eng, "synd", "synd_valid", "synd_ready",
                             {"synd": "synd_synd", "ctx": "synd_ctx"}, stall=self.synd_stall)
        self.synd.gate = self._synd_gate
        self.sink = VrSink(eng, "out", "out_valid", "out_ready",
                           {"tsyn": "out_tsyn", "gamma": "out_gamma", "n_era": "out_n_era",
                            "overflow": "out_overflow", "ctx": "out_ctx"},
                           ready_prob=self.out_ready)
        self.sb = OrderedScoreboard("era_sb", self)
        self.scoreboards.append(self.sb)
        self.sink.on_recv.append(self.sb.receive)
        self.src.on_fire.append(self._on_in)
        self.synd.on_fire.append(self._on_synd)
        self.sink.on_recv.append(self._on_out)
        eng.watch_registered("in_ready", "synd_ready", "out_valid")
        self.eof_cycle = {}
        self.synd_cycle = {}
        self.case_e = {}
        self.lat_pass = []  # e = 0: synd -> out valid
        self.lat_era = []  # e > 0: (e, cycles from max(eof, synd) to out valid)

    def _synd_gate(self, item):
        done = self.eof_cycle.get(item["ctx"])
        return done is not None and self.engine.cycle >= done + SYN_LATENCY + self.synd_delay

    def _on_in(self, cycle, item):
        if item["eof"]:
            self.eof_cycle[item["ctx"]] = cycle

    def _on_synd(self, cycle, item):
        self.synd_cycle[item["ctx"]] = cycle

    def _on_out(self, item):
        ctx = item["ctx"]
        if ctx not in self.synd_cycle or ctx not in self.case_e:
            return
        e = self.case_e.pop(ctx)
        s = self.synd_cycle.pop(ctx)
        f = self.eof_cycle.pop(ctx)
        if e == 0:
            self.lat_pass.append(item["_first_valid"] - s)
        else:
            self.lat_era.append((e, item["_first_valid"] - max(s, f)))

    def flush_all(self):
        self.src.flush()
        self.synd.flush()
        self.sb.flush()
        self.eof_cycle.clear()
        self.synd_cycle.clear()
        self.case_e.clear()

    def send_case(self, case, prof_idx, ctx=None, desc=""):
        p = self.params.p
        t2 = 2 * self.params.t_max
        nc = t2 + 1
        prof = case.prof
        ctx = self.next_ctx(prof_idx) if ctx is None else ctx
        for beat in frame(prof, p, case.rx, case.era):
            self.src.put({"sym": pack_list(beat["sym"], SYM_W), "era": pack_list(beat["era"], 1),
                          "lane_vld": pack_list(beat["vld"], 1), "sof": beat["sof"],
                          "eof": beat["eof"], "ctx": ctx})
        synd = list(case.synd) + [0] * (t2 - prof.nk)
        self.synd.put({"synd": pack_list(synd, SYM_W), "ctx": ctx})
        e = case.n_era
        ovf = 1 if e > prof.nk else 0
        self.case_e[ctx] = e
        exp_gamma = None if ovf else list(case.gamma) + [0] * (nc - len(case.gamma))
        exp_tsyn = None if ovf else errata_syndromes(prof, case.synd, case.gamma, e) + \
            [0] * (t2 - prof.nk)
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} e={e} era={case.era[:10]} "
                f"{desc}")

        def check(actual):
            out = []
            if actual["ctx"] != ctx:
                out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
            if actual["overflow"] != ovf:
                out.append(f"overflow {actual['overflow']}, expected {ovf}")
            if ovf:
                return out
            if actual["n_era"] != e:
                out.append(f"n_era {actual['n_era']}, expected {e}")
            got = unpack_list(actual["gamma"], SYM_W, nc)
            bad = [j for j in range(nc) if got[j] != exp_gamma[j]]
            if bad:
                out.append(f"gamma[{bad[0]}] = {got[bad[0]]:#x}, expected "
                           f"{exp_gamma[bad[0]]:#x} (differ at {bad[:8]})")
            got = unpack_list(actual["tsyn"], SYM_W, t2)
            bad = [j for j in range(t2) if got[j] != exp_tsyn[j]]
            if bad:
                out.append(f"tsyn[{bad[0]}] = {got[bad[0]]:#x}, expected "
                           f"{exp_tsyn[bad[0]]:#x} (differ at {bad[:8]})")
            return out

        self.sb.expect(text, check)
        return ctx

    def random_case(self, prof, ovf_prob=0.1):
        rng = self.rng
        if rng.random() < ovf_prob:
            e = rng.randrange(prof.nk + 1, min(prof.n, prof.nk + 2 * self.params.p) + 1)
        else:
            e = rng.randrange(prof.punct, prof.nk + 1)
        v = rng.randrange(0, max(0, (prof.nk - e) // 2) + 1) if e <= prof.nk else 0
        return make_case(prof, rng, v, e - prof.punct, check_decode=False)

    def report_latency(self, label):
        if self.lat_pass:
            lo, hi = min(self.lat_pass), max(self.lat_pass)
            verdict = "within" if hi <= ERA_BUDGET else "OVER"
            self.figure(f"era P={self.params.p} {label}: e=0 syndromes -> out valid min {lo} "
                        f"max {hi} cycles (budget {ERA_BUDGET}, {verdict})")
        if self.lat_era:
            by_e = {}
            for e, lat in self.lat_era:
                by_e.setdefault(e, []).append(lat)
            text = ", ".join(f"e={e}: {min(v)}..{max(v)}" for e, v in sorted(by_e.items()))
            self.figure(f"era P={self.params.p} {label}: e>0 max(last beat, syndromes) -> out "
                        f"valid cycles {text}")
