"""Self-check of the test memory's fixed read latency (set_read_latency), which the performance
tests use: at each latency L of the targets table's measurements (2, 64 and 128 cycles), a
four-codeword RS(255,239) decode job runs with no stalls, and the AXI monitor's AR-to-first-R
distance of every read burst (descriptor fetch and data) must be at least L, and exactly L for
at least one burst (the memory adds nothing beyond L when RREADY is high); the engine must have
had more than one read burst outstanding at once (the memory pipelines bursts). The decoded
data, records and completions are checked by the scoreboard as in every test."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job

LATENCIES = (2, 64, 128)


@pyuvm.test()
class MemReadLatencyTest(ErsBaseTest):
    budget_cycles = 100_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        mon = env.monitor
        errs = []
        for i, lat in enumerate(LATENCIES):
            env.mem.set_read_latency(lat)
            t0 = mon.cycle
            mon.max_rd = 0
            job = decode_job(env, 0, 0x4E0 + i, 0, [rng.randint(0, 8) for _ in range(4)], 0, 0)
            await env.drv.submit(0, [job])
            await env.drv.run_until_done([0], interval=50)
            got = mon.read_latencies(after=t0)
            env.logger.info(f"read latency {lat}: {len(got)} bursts, AR to first R "
                            f"{min(got)}..{max(got)} cycles, at most {mon.max_rd} bursts "
                            f"outstanding")
            if not got or min(got) != lat:
                errs.append(f"latency {lat}: AR to first R {min(got, default=None)} cycles "
                            f"at least, {lat} expected")
            if mon.max_rd < 2:
                errs.append(f"latency {lat}: at most {mon.max_rd} read burst outstanding")
        env.mem.set_read_latency(None)
        await self.finish()
        if errs:
            raise AssertionError("test memory read latency: " + "; ".join(errs))
