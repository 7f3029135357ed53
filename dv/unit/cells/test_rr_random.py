"""ers_rr_arb: random request vectors (sparse, dense, single requester) and random accept,
checked against the reference every cycle; fairness: a requester that keeps asking is granted
within N accepted grants."""

import pyuvm

from rr_base_test import RR_SCOPES, RrBaseTest
from unit.lib.unit_test_base import scoped


class RrRandomTest(RrBaseTest):
    async def body(self):
        n = self.params.n
        rng = self.rng
        self.waiting = {}
        self.arb.on_cycle.append(self._fairness)
        for density in (0.2, 0.5, 0.9):
            self.arb.req_fn = lambda cycle, d=density: sum(
                1 << i for i in range(n) if rng.random() < d)
            self.arb.accept_fn = lambda cycle: rng.random() < 0.7
            await self.engine.cycles(600)
        # Persistent requesters: a fixed subset asks every cycle.
        for _ in range(4):
            subset = rng.getrandbits(n) or 1
            self.arb.req_fn = lambda cycle, s=subset: s
            await self.engine.cycles(100)
        self.figure(f"rr_arb N={n} random: grants per requester {self.grants}")

    def _fairness(self, cycle, req, accept, grant):
        # Accepted grants seen by each requester since it last won while asking throughout.
        n = self.params.n
        for i in range(n):
            if not (req >> i) & 1:
                self.waiting.pop(i, None)
                continue
            if grant == 1 << i and accept:
                self.waiting.pop(i, None)
            elif accept and grant:
                self.waiting[i] = self.waiting.get(i, 0) + 1
                if self.waiting[i] >= n:
                    self.engine.error(f"cycle {cycle}: requester {i} waited "
                                      f"{self.waiting[i]} accepted grants")


for _scope in RR_SCOPES:
    pyuvm.test()(scoped(RrRandomTest, _scope))
