"""ers_wrr_arb: "a requester that drops its request loses the rest of its turn", also when no
grant is accepted while it is away. Every requester asks with weight 3; once requester 0 has
won the first grant of its turn, it drops its request for one cycle in which no grant is
accepted (variant a: the others ask with accept low; variant b: nobody asks), then asks
again with the others: the next accepted grant must go to another requester, and 0 must not
win again before each of the others has had its turn."""

import pyuvm

from unit.lib.unit_test_base import scoped
from wrr_base_test import WRR_SCOPES, WrrBaseTest


class WrrDropTest(WrrBaseTest):
    async def body(self):
        n = self.params.n
        if n < 2:
            return
        full = (1 << n) - 1
        for variant in ("others asking, accept low", "nobody asking"):
            weights = [3] * n
            self.arb.req_fn = lambda cycle: 0
            await self.engine.cycles(2)
            self.set_weights(weights)
            await self.engine.apply_reset(2)
            self.arb.accept_fn = lambda cycle: 1
            self.arb.req_fn = lambda cycle: full
            # Requester 0 wins first after reset (the rotation starts at 0): one grant of its
            # turn, then the drop.
            mark = len(self.arb.log)
            await self.engine.wait_until(lambda: self.accepted(mark)[-1:] == [0], 50,
                                         "turn of 0")
            drop_at = len(self.arb.log)
            if variant == "nobody asking":
                self.arb.req_fn = lambda cycle: 0
            else:
                self.arb.req_fn = lambda cycle: full & ~1
                self.arb.accept_fn = lambda cycle: 0
            await self.engine.cycles(1)
            self.arb.req_fn = lambda cycle: full
            self.arb.accept_fn = lambda cycle: 1
            await self.engine.cycles(3 * sum(weights))
            seq = self.accepted(drop_at)
            others = 3 * (n - 1)
            first0 = seq.index(0) if 0 in seq else None
            if first0 is None or first0 < others:
                self.engine.error(f"{variant}: after dropping its request with no grant "
                                  f"accepted, requester 0 won again after {first0} grants, "
                                  f"expected after the others' {others} (turns of weight "
                                  f"3): grants {seq[:12]}")


for _scope in WRR_SCOPES:
    pyuvm.test()(scoped(WrrDropTest, _scope))
