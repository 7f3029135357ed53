"""Base test of the ers_fifo bench: a source on the write side, a sink on the read side, an
in-order data scoreboard and a cycle-by-cycle model of the specified state: count = entries
stored, wr_ready = count < DEPTH, rd_valid = count > 0, rd_data = the oldest entry. A written
entry becomes visible at the read side in the next cycle (no fall-through)."""

from collections import deque
from types import SimpleNamespace

from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.unit_test_base import UnitTestBase

# Instances of the cell in tb_cells (see bench.py).
FIFO_SCOPES = ["fifo_d4", "fifo_d5", "fifo_d1"]
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource


class FifoModel:
    """Reference of the FIFO state, checked in every cycle before the cycle's transfers."""

    def __init__(self, test):
        self.test = test
        self.engine = test.engine
        dut = test.dut
        self.h = {n: getattr(dut, n) for n in ("wr_valid", "wr_ready", "rd_valid", "rd_ready",
                                              "rd_data", "wr_data", "count")}
        self.entries = deque()
        self.max_count = 0
        self.both_fired = 0
        self.engine.add_agent(self)

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.engine.in_reset:
            self.entries.clear()
            return
        depth = self.test.params.depth
        v = {n: int(h.value) for n, h in self.h.items()}
        n = len(self.entries)
        err = self.engine.error
        if v["count"] != n:
            err(f"cycle {cycle}: count {v['count']}, model {n}")
        if v["wr_ready"] != int(n < depth):
            err(f"cycle {cycle}: wr_ready {v['wr_ready']} with {n} of {depth} stored")
        if v["rd_valid"] != int(n > 0):
            err(f"cycle {cycle}: rd_valid {v['rd_valid']} with {n} stored")
        if n and v["rd_data"] != self.entries[0]:
            err(f"cycle {cycle}: rd_data {v['rd_data']:#x}, oldest entry {self.entries[0]:#x}")
        wr = v["wr_valid"] and v["wr_ready"]
        rd = v["rd_valid"] and v["rd_ready"]
        if wr and rd:
            self.both_fired += 1
        if rd and self.entries:
            self.entries.popleft()
        if wr:
            self.entries.append(v["wr_data"])
        self.max_count = max(self.max_count, len(self.entries))


class FifoBaseTest(UnitTestBase):
    stall = 0.3
    ready_prob = 0.7

    def read_params(self):
        return SimpleNamespace(w=int(self.dut.par_w.value), depth=int(self.dut.par_depth.value))

    def build_env(self):
        eng = self.engine
        self.src = VrSource(eng, "wr", "wr_valid", "wr_ready", {"data": "wr_data"},
                            stall=self.stall)
        self.sink = VrSink(eng, "rd", "rd_valid", "rd_ready", {"data": "rd_data"},
                           ready_prob=self.ready_prob)
        self.model = FifoModel(self)
        self.sb = OrderedScoreboard("fifo_sb", self)
        self.scoreboards.append(self.sb)
        self.src.on_fire.append(self._on_write)
        self.sink.on_recv.append(self.sb.receive)
        eng.watch_registered("wr_ready", "rd_valid", "count", "rd_data")

    def _on_write(self, cycle, item):
        data = item["data"]
        self.sb.expect(f"entry {data:#x} written in cycle {cycle}",
                       lambda actual, d=data: [] if actual["data"] == d else
                       [f"read {actual['data']:#x}, expected {d:#x}"])

    def put_random(self, count):
        for _ in range(count):
            self.src.put({"data": self.rng.getrandbits(self.params.w)})
