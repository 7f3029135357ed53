"""Base test of the ers_skid bench: a source on the input, a sink on the output and an
in-order scoreboard (no loss, no duplication, order). in_ready, out_valid and out_data must
be registers (checked every cycle by the engine)."""

from types import SimpleNamespace

from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.unit_test_base import UnitTestBase

# Instances of the cell in tb_cells (see bench.py).
SKID_SCOPES = ["skid"]
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource


class SkidBaseTest(UnitTestBase):
    stall = 0.3
    ready_prob = 0.7

    def read_params(self):
        return SimpleNamespace(w=int(self.dut.par_w.value))

    def build_env(self):
        eng = self.engine
        self.src = VrSource(eng, "in", "in_valid", "in_ready", {"data": "in_data"},
                            stall=self.stall)
        self.sink = VrSink(eng, "out", "out_valid", "out_ready", {"data": "out_data"},
                           ready_prob=self.ready_prob)
        self.sb = OrderedScoreboard("skid_sb", self)
        self.scoreboards.append(self.sb)
        self.src.on_fire.append(self._on_in)
        self.sink.on_recv.append(self.sb.receive)
        eng.watch_registered("in_ready", "out_valid", "out_data")
        self.fire_cycle = []

    def _on_in(self, cycle, item):
        data = item["data"]
        self.fire_cycle.append(cycle)
        self.sb.expect(f"beat {data:#x} taken in cycle {cycle}",
                       lambda actual, d=data: [] if actual["data"] == d else
                       [f"out {actual['data']:#x}, expected {d:#x}"])

    def put_random(self, count):
        for _ in range(count):
            self.src.put({"data": self.rng.getrandbits(self.params.w)})
