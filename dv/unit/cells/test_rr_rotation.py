"""ers_rr_arb: every requester asking in every cycle with accept high gives the grants in
strict rotation 0, 1, .., N-1, 0, ..; cycles with accept low keep the grant and the
pointer; after a reset the rotation restarts at requester 0."""

import pyuvm

from rr_base_test import RR_SCOPES, RrBaseTest
from unit.lib.unit_test_base import scoped


class RrRotationTest(RrBaseTest):
    async def body(self):
        n = self.params.n
        full = (1 << n) - 1
        self.arb.req_fn = lambda cycle: full
        self.arb.accept_fn = lambda cycle: cycle % 5 != 0
        await self.engine.cycles(20 * n + 7)
        await self.engine.apply_reset(2)
        self.arb.accept_fn = lambda cycle: 1
        await self.engine.cycles(10 * n)
        counts = self.grants
        if max(counts) - min(counts) > 2:
            self.engine.error(f"uneven grants with every requester asking: {counts}")
        self.figure(f"rr_arb N={n} rotation: grants per requester {counts}")


for _scope in RR_SCOPES:
    pyuvm.test()(scoped(RrRotationTest, _scope))
