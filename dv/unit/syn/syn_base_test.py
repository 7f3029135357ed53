"""Base test of the ers_syn bench: agents on the decode stream (in) and the syndrome output,
an in-order scoreboard of the syndromes (exact, entries at and above n-k zero) and the
codeword context, and latency bookkeeping (last input beat to syndromes valid)."""

from model.rs_model import SYM_W, frame, make_case, pack_list, unpack_list
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource

# Architecture latency budget: syndromes final 2 cycles after the last beat.
SYN_BUDGET = 2


class SynBaseTest(UnitTestBase):
    in_stall = 0.3
    out_ready = 0.7

    def build_env(self):
        eng = self.engine
        self.prof = ProfTable(eng, self.params)
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"sym": "in_sym", "era": "in_era", "lane_vld": "in_lane_vld",
                             "sof": "in_sof", "eof": "in_eof", "ctx": "in_ctx"},
                            stall=self.in_stall)
        self.sink = VrSink(eng, "out", "out_valid", "out_ready",
                           {"synd": "out_synd", "ctx": "out_ctx"}, ready_prob=self.out_ready)
        self.sb = OrderedScoreboard("syn_sb", self)
        self.scoreboards.append(self.sb)
        self.sink.on_recv.append(self.sb.receive)
        self.src.on_fire.append(self._on_fire)
        self.sink.on_recv.append(self._on_out)
        eng.watch_registered("in_ready", "out_valid")
        self.last_beat = {}  # ctx -> cycle of the last input beat
        self.latencies = []

    def _on_fire(self, cycle, item):
        if item["eof"]:
            self.last_beat[item["ctx"]] = cycle

    def _on_out(self, item):
        last = self.last_beat.pop(item["ctx"], None)
        if last is not None:
            self.latencies.append(item["_first_valid"] - last)

    def send_case(self, case, prof_idx, ctx=None, desc=""):
        """Queue the framed beats of a DecodeCase and the expected syndromes."""
        p = self.params.p
        t2 = 2 * self.params.t_max
        prof = case.prof
        ctx = self.next_ctx(prof_idx) if ctx is None else ctx
        for beat in frame(prof, p, case.rx, case.era):
            self.src.put({"sym": pack_list(beat["sym"], SYM_W), "era": pack_list(beat["era"], 1),
                          "lane_vld": pack_list(beat["vld"], 1), "sof": beat["sof"],
                          "eof": beat["eof"], "ctx": ctx})
        expected = list(case.synd) + [0] * (t2 - prof.nk)
        text = (f"{prof.name} profile {prof_idx} ctx {ctx:#x} v={case.n_err} e={case.n_era} "
                f"err={case.err[:8]} era={case.era[:8]} {desc}")

        def check(actual):
            out = []
            got = unpack_list(actual["synd"], SYM_W, t2)
            bad = [j for j in range(t2) if got[j] != expected[j]]
            if bad:
                j = bad[0]
                out.append(f"synd[{j}] = {got[j]:#x}, expected {expected[j]:#x} "
                           f"({len(bad)} entries differ: {bad[:8]})")
            if actual["ctx"] != ctx:
                out.append(f"ctx {actual['ctx']:#x}, expected {ctx:#x}")
            return out

        self.sb.expect(text, check)
        return ctx

    def random_case(self, prof, beyond=False):
        rng = self.rng
        e = rng.randrange(prof.punct, prof.nk + 1)
        if beyond:
            v = rng.randrange(0, prof.n - e + 1) if rng.random() < 0.2 else (prof.nk - e) // 2 + 1
            v = min(v, prof.n - e)
        else:
            v = rng.randrange(0, (prof.nk - e) // 2 + 1)
        return make_case(prof, rng, v, e - prof.punct, check_decode=not beyond and
                         rng.random() < 0.25)

    def report_latency(self, label):
        if not self.latencies:
            self.figure(f"syn {label}: no latency samples")
            return
        lo, hi = min(self.latencies), max(self.latencies)
        verdict = "within" if hi <= SYN_BUDGET else "OVER"
        self.figure(f"syn P={self.params.p} {label}: last beat -> syndromes valid "
                    f"min {lo} max {hi} cycles (budget {SYN_BUDGET}, {verdict})")
