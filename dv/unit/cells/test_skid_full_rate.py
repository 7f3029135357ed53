"""ers_skid: with the input always valid and out_ready always high, one beat per cycle with
in_ready never low, and every beat out one cycle after it was taken."""

import pyuvm

from skid_base_test import SKID_SCOPES, SkidBaseTest
from unit.lib.unit_test_base import scoped


class SkidFullRateTest(SkidBaseTest):
    stall = 0.0
    ready_prob = 1.0

    async def body(self):
        self.put_random(400)
        await self.drain()
        fires = self.fire_cycle
        if fires[-1] - fires[0] + 1 != len(fires):
            self.engine.error(f"{len(fires)} beats took {fires[-1] - fires[0] + 1} cycles")
        lat = {item["_cycle"] - f for item, f in zip(self.sink.received, fires)}
        if lat != {1}:
            self.engine.error(f"input-to-output latency {sorted(lat)}, expected 1 cycle")
        self.figure(f"skid full rate: {len(fires)} beats in {fires[-1] - fires[0] + 1} cycles, "
                    f"latency {sorted(lat)}")


for _scope in SKID_SCOPES:
    pyuvm.test()(scoped(SkidFullRateTest, _scope))
