"""ers_wrr_arb: a requester that drops its request in the middle of its turn loses the rest
of it: with others asking, its next grant comes only after the others' turns. A requester
whose turn is used up while others ask does not win again before them."""

import pyuvm

from wrr_base_test import WRR_SCOPES, WrrBaseTest
from unit.lib.unit_test_base import scoped


class WrrTurnTest(WrrBaseTest):
    async def body(self):
        n = self.params.n
        if n < 2:
            return
        full = (1 << n) - 1
        weights = [4] * n
        self.set_weights(weights)
        await self.engine.apply_reset(2)
        self.arb.req_fn = lambda cycle: full
        # Wait for requester 0's turn to start, then drop it after two grants.
        await self.engine.wait_until(lambda: self.accepted()[-1:] == [0], 200, "turn of 0")
        await self.engine.wait_until(lambda: self.accepted()[-2:] == [0, 0], 200, "two grants")
        drop_at = len(self.arb.log)
        self.arb.req_fn = lambda cycle: full & ~1
        await self.engine.cycles(1)
        self.arb.req_fn = lambda cycle: full
        await self.engine.cycles(sum(weights) * 2)
        seq = self.accepted(drop_at)
        others = sum(weights[1:])
        first0 = seq.index(0) if 0 in seq else None
        if first0 is None or first0 < others:
            self.engine.error(f"after dropping its request, requester 0 won again after "
                              f"{first0} grants, expected after the others' {others}: {seq[:20]}")


for _scope in WRR_SCOPES:
    pyuvm.test()(scoped(WrrTurnTest, _scope))
