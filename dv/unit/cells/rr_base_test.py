"""Base test of the ers_rr_arb bench. Reference model from the cell's specification: the
grant is one-hot (zero without requests), combinational from req; the first requester at or
after the priority pointer (cyclically) wins; the pointer moves past the granted requester
when accept is high; it starts at requester 0 after reset. Checked every cycle."""

from types import SimpleNamespace

from arb_agent import ArbAgent
from unit.lib.unit_test_base import UnitTestBase

# Instances of the cell in tb_cells (see bench.py).
RR_SCOPES = ["rr_n4", "rr_n5", "rr_n1"]


class RrBaseTest(UnitTestBase):
    def read_params(self):
        return SimpleNamespace(n=int(self.dut.par_n.value))

    def build_env(self):
        self.arb = ArbAgent(self.engine, self.params.n)
        self.arb.on_cycle.append(self._check)
        self.arb.on_reset.append(self._reset)
        self.ptr = 0
        self.grants = [0] * self.params.n

    def _reset(self):
        self.ptr = 0

    def expected(self, req):
        n = self.params.n
        for k in range(n):
            i = (self.ptr + k) % n
            if (req >> i) & 1:
                return 1 << i
        return 0

    def _check(self, cycle, req, accept, grant):
        want = self.expected(req)
        if grant != want:
            self.engine.error(f"cycle {cycle}: req {req:#x} pointer {self.ptr}: grant "
                              f"{grant:#x}, expected {want:#x}")
        if accept and want:
            g = want.bit_length() - 1
            self.grants[g] += 1
            self.ptr = (g + 1) % self.params.n
