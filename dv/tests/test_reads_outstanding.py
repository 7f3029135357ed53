"""Reads outstanding: a three-copy combine-and-decode job with an erasure bitmap (every read
stream busy) and a long decode job, with the memory's R channel slowed down (long R valid gaps)
and its AR queue deep, so that read bursts pile up. The AXI monitor sees AXI_MAX_RD read bursts
outstanding at once (16 in enterprise, 4 in boot), never more (the bound protocol checker
counts too), and both jobs complete with correct data and records."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job, stream_job


@pyuvm.test()
class ReadsOutstandingTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_read_queue(64)  # the memory accepts every AR the engine issues
        env.mem.set_stalls(prob=0.5, max_run=24, channels=("r",))
        t = env.profiles[0].t
        n = 8
        jobs = [stream_job(env, 0, 0x610, 0, [rng.randint(0, t // 2) for _ in range(n)],
                           copies=3, erasures=[1] * n),
                decode_job(env, 0, 0x611, 0, [rng.randint(0, t) for _ in range(n)])]
        await env.drv.submit(0, jobs)
        await self.finish()
        want = env.params["AXI_MAX_RD"]
        got = env.monitor.max_rd
        per_id = env.monitor.max_rd_ids
        env.logger.info(f"most read bursts outstanding: {got} (AXI_MAX_RD {want}), per ARID "
                        f"{per_id}")
        if got != want:
            raise AssertionError(f"at most {got} read bursts outstanding seen (per ARID "
                                 f"{per_id}), expected {want}")
