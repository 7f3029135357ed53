"""Encode and decode jobs interleaved in one queue (RS(255,239); boot RS(255,247)): jobs of 1,
4 and 16 codewords alternate between the two opcodes and are submitted at once, so the output
merge must keep dispatch order across the encoder and decoder streams while both are busy;
random memory latency and backpressure on every AXI channel. Every destination byte, status
record (decode jobs only) and completion entry is checked."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import decode_job, encode_job


@pyuvm.test()
class EncDecMixTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_stalls(prob=0.15, max_run=4)
        t = env.profiles[0].t
        jobs = []
        for i, count in enumerate((1, 4, 16, 1, 16, 4, 1, 1)):
            tag = 0x900 + i
            if i % 2:
                jobs.append(decode_job(env, 0, tag, 0, [rng.randint(0, t) for _ in range(count)]))
            else:
                jobs.append(encode_job(env, 0, tag, 0, count))
        env.logger.info(f"{len(jobs)} jobs alternating encode and decode, "
                        f"{sum(j.desc.count for j in jobs)} codewords")
        await env.drv.submit(0, jobs)
        await self.finish()
