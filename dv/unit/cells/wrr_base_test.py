"""Base test of the ers_wrr_arb bench. Specified behaviour: requester i may win up to
weight[i] consecutive grants (weight 0 counts as 1) before the turn passes on, in round-robin
order; a requester that drops its request loses the rest of its turn; grant one-hot or zero,
only to a requester (ers_chk_onehot). The weights are driven from the bench."""

from types import SimpleNamespace

from arb_agent import ArbAgent
from unit.lib.unit_test_base import UnitTestBase

# Instances of the cell in tb_cells (see bench.py).
WRR_SCOPES = ["wrr_n8", "wrr_n3"]


class WrrBaseTest(UnitTestBase):
    def read_params(self):
        return SimpleNamespace(n=int(self.dut.par_n.value), ww=int(self.dut.par_ww.value))

    def build_env(self):
        self.arb = ArbAgent(self.engine, self.params.n)
        self.weights = [1] * self.params.n
        self.dut.weight.value = 0

    def set_weights(self, weights):
        self.weights = list(weights)
        ww = self.params.ww
        value = sum((w & ((1 << ww) - 1)) << (i * ww) for i, w in enumerate(weights))

        def write():
            self.dut.weight.value = value

        self.engine.schedule(write)

    def eff(self, i):
        return max(1, self.weights[i])

    def accepted(self, start=0):
        """Requester index of every accepted grant logged since index start."""
        return [g.bit_length() - 1 for _, _, acc, g in self.arb.log[start:] if acc and g]
