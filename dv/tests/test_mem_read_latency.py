"""Self-check of the test memory's fixed read latency (set_read_latency), which the performance
tests use: at each latency L of the targets table's measurements (2, 64 and 128 cycles), a
four-codeword RS(255,239) decode job runs with no stalls, and the AXI monitor's AR-to-first-R
distance of every read burst (descriptor fetch and data) must be at least L, and exactly L for
at least one burst (the memory adds nothing beyond L when RREADY is high); the engine must have
had more than one read burst outstanding at once (the memory pipelines bursts). Then, at 64
cycles with random R stalls, a decode job whose second copy-0 burst answers SLVERR on its first
beat and a clean job behind it: the error is given once, the first job completes with the
read-error status naming copy 0 and SLVERR, the second with correct data, and no burst answers
before 64 cycles. The decoded data, records and completions are checked by the scoreboard as in
every test."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import RS_COPY, check_completed, read_areas
from env.stimulus import decode_job
from model.top_model import error_outcome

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
        # Error injection and R stalls under the fixed latency.
        lat = LATENCIES[1]
        env.mem.set_read_latency(lat)
        env.mem.set_stalls(prob=0.1, max_run=3, channels=("r",))
        t0 = mon.cycle
        sl = int(AxiResp.SLVERR)
        bad = decode_job(env, 0, 0x4E8, 0, [rng.randint(0, 8) for _ in range(4)], 0, 0)
        good = decode_job(env, 0, 0x4E9, 0, [rng.randint(0, 8) for _ in range(2)], 0, 0)
        lo, hi = read_areas(bad)[0][1:]
        rule = env.mem.add_error("r", lo, hi, sl, ids=RS_COPY[0], beats="first", skip=1)
        bad.outcomes = [error_outcome("r", RS_COPY[0], sl)]
        await env.drv.submit(0, [bad, good])
        await env.drv.run_until_done([0], interval=50)
        got = mon.read_latencies(after=t0)
        given = env.mem.errors(side="r")
        env.logger.info(f"read latency {lat} with R stalls: {len(got)} bursts, AR to first R "
                        f"{min(got)}..{max(got)} cycles; errors given {given}")
        if min(got) < lat:
            errs.append(f"latency {lat} with R stalls: a burst answered after {min(got)} cycles")
        if rule.hits != 1 or len(given) != 1 or given[0].beat != 0 or given[0].resp != sl:
            errs.append(f"error rule hit {rule.hits} times, errors given {given}")
        env.mem.set_stalls(0)
        env.mem.set_read_latency(None)
        await self.finish()
        check_completed(env, [bad, good], {bad.tag: bad.outcomes[0].status, good.tag: 0})
        if errs:
            raise AssertionError("test memory read latency: " + "; ".join(errs))
