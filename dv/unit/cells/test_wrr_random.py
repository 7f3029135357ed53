"""ers_wrr_arb: random requests and accept with random weights. Checked in every cycle:
a requester gets at most max(weight, 1) consecutive accepted grants while another requester
asks; a requester that keeps asking is granted before the others have used a full round of
their weights (sum of max(weight, 1) of the others)."""

import pyuvm

from wrr_base_test import WRR_SCOPES, WrrBaseTest
from unit.lib.unit_test_base import scoped


class WrrRandomTest(WrrBaseTest):
    async def body(self):
        n = self.params.n
        rng = self.rng
        self.arb.on_cycle.append(self._check)
        self.arb.on_reset.append(self._reset)
        self._reset()
        for rnd in range(6):
            self.arb.req_fn = lambda cycle: 0
            await self.engine.cycles(2)
            self.set_weights([rng.randrange(0, 5) for _ in range(n)])
            await self.engine.apply_reset(2)
            for density in (0.3, 0.7, 0.95):
                self.arb.req_fn = lambda cycle, d=density: sum(
                    1 << i for i in range(n) if rng.random() < d)
                self.arb.accept_fn = lambda cycle: rng.random() < 0.75
                await self.engine.cycles(300)

    def history(self, depth=12):
        """The last cycles as (cycle, req, accept, grant), for the error text."""
        recs = self.arb.log[-depth:]
        return "weights " + str(self.weights) + ", last cycles (cycle, req, accept, grant): " + \
            " ".join(f"({c},{r:#x},{a},{g:#x})" for c, r, a, g in recs)

    def _reset(self):
        self.run_owner = None
        self.run_len = 0
        self.waiting = {}

    def _check(self, cycle, req, accept, grant):
        n = self.params.n
        if self.run_owner is not None and not (req >> self.run_owner) & 1:
            self.run_owner, self.run_len = None, 0  # it dropped: its turn is over
        if not (accept and grant):
            return
        g = grant.bit_length() - 1
        others = req & ~grant
        if g == self.run_owner:
            self.run_len += 1
        else:
            self.run_owner, self.run_len = g, 1
        if self.run_len > self.eff(g) and others:
            self.engine.error(f"cycle {cycle}: requester {g} won {self.run_len} consecutive "
                              f"grants (weight {self.weights[g]}) with others asking "
                              f"({req:#x}); {self.history()}")
            self.run_len = 1
        if self.run_len > self.eff(g):
            self.run_len = 1  # a new turn: nobody else asked
        for i in range(n):
            if not (req >> i) & 1:
                self.waiting.pop(i, None)
            elif i == g:
                self.waiting.pop(i, None)
            else:
                self.waiting[i] = self.waiting.get(i, 0) + 1
                bound = sum(self.eff(j) for j in range(n) if j != i)
                if self.waiting[i] > bound:
                    self.engine.error(f"cycle {cycle}: requester {i} waited "
                                      f"{self.waiting[i]} accepted grants (bound {bound}); "
                                      f"{self.history()}")
                    self.waiting[i] = 0


for _scope in WRR_SCOPES:
    pyuvm.test()(scoped(WrrRandomTest, _scope))
