"""ers_wrr_arb: every requester asking, accept high: the grants come in turns of exactly
max(weight, 1) consecutive grants in round-robin order, so over whole rounds the share of each
requester equals its weight over the sum of weights (weight 0 counts as 1). Several random
weight sets, including zero and the maximum weight."""

import pyuvm

from wrr_base_test import WRR_SCOPES, WrrBaseTest
from unit.lib.unit_test_base import scoped


class WrrShareTest(WrrBaseTest):
    async def body(self):
        n = self.params.n
        wmax = (1 << self.params.ww) - 1
        full = (1 << n) - 1
        rng = self.rng
        sets = [[rng.randrange(0, 6) for _ in range(n)] for _ in range(3)]
        sets.append([0] * n)
        sets.append([wmax if i == 0 else 1 for i in range(n)])
        for weights in sets:
            # Weights change only with no requests pending (between runs).
            self.arb.req_fn = lambda cycle: 0
            await self.engine.cycles(2)
            self.set_weights(weights)
            await self.engine.apply_reset(2)
            start = len(self.arb.log)
            rounds = 6
            total = rounds * sum(self.eff(i) for i in range(n))
            self.arb.req_fn = lambda cycle: full
            await self.engine.wait_until(lambda: len(self.accepted(start)) >= total,
                                         total * 2 + 50, "grants")
            seq = self.accepted(start)[:total]
            runs = []
            for g in seq:
                if runs and runs[-1][0] == g:
                    runs[-1][1] += 1
                else:
                    runs.append([g, 1])
            want = [[i % n, self.eff(i % n)] for i in range(rounds * n)]
            # The first turn after reset may start at any requester; rotate to it.
            first = runs[0][0] if runs else 0
            want = [[(g + first) % n, self.eff((g + first) % n)] for g, _ in want]
            if n == 1:
                want = [[0, total]]
            if runs != want:
                self.engine.error(f"weights {weights}: turns {runs[:2 * n]}, expected "
                                  f"{want[:2 * n]}")
            counts = [seq.count(i) for i in range(n)]
            self.figure(f"wrr_arb N={n} weights {weights}: grants {counts} of {total} "
                        f"(expected {[rounds * self.eff(i) for i in range(n)]})")


for _scope in WRR_SCOPES:
    pyuvm.test()(scoped(WrrShareTest, _scope))
