"""Reset in the middle of traffic, then a clean run: with decode jobs in flight and random
memory stalls, both resets are asserted (the memory model drops its transactions too); the
software brings the engine up again on fresh rings, the register block answers, and two new
jobs complete with every byte, record and completion checked and the engine idle."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job


@pyuvm.test()
class ResetTrafficTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        t = env.profiles[0].t
        await self.bring_up()
        env.mem.set_stalls(prob=0.2, max_run=4)
        jobs = [decode_job(env, 0, 0x300 + i, 0, [rng.randint(0, t) for _ in range(32)])
                for i in range(3)]
        await env.drv.submit(0, jobs)
        # Wait for the first written data beats, then somewhere inside the traffic.
        while not env.monitor.w:
            await env.clk.core_cycles(16)
        await env.clk.core_cycles(rng.randint(20, 400))
        env.logger.info(f"reset at cycle {env.monitor.cycle} with {len(env.monitor.r)} R and "
                        f"{len(env.monitor.w)} W beats done")
        await env.clk.reset()
        env.sb.resync()
        env.drv.queues.clear()
        env.monitor.clear()
        await self.bring_up()
        jobs = [decode_job(env, 0, 0x310 + i, 0, [rng.randint(0, t) for _ in range(n)])
                for i, n in enumerate((16, 3))]
        await env.drv.submit(0, jobs)
        await self.finish()
