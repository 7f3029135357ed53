"""Bursts at 4 KB boundaries with unaligned addresses: decode and encode jobs whose sources,
destinations and status-record arrays start at odd byte addresses a few bytes to a few hundred
bytes below a 4 KB boundary, with random memory stalls. No AR or AW burst is longer than 16
beats or crosses 4 KB, read and write bursts are split exactly at the boundaries, and every job
completes with correct data and records (unaligned first and last beats written through their
strobes: the whole memory is checked at the end, guard bytes included)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_COPY, WC_DATA
from env.stimulus import decode_job, encode_job

PAGE = 4096


@pyuvm.test()
class Burst4kTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_stalls(prob=0.1, max_run=3)
        t = env.profiles[0].t
        alloc = env.memmap.data

        def straddle(nbytes, name, misalign=None, align=64):
            """A buffer that starts an odd number of bytes below a 4 KB boundary."""
            chunk = alloc(nbytes + 2 * PAGE, name, 0)
            boundary = (chunk + PAGE + PAGE - 1) // PAGE * PAGE
            below = rng.randrange(1, min(nbytes, 400)) | 1
            return boundary - below

        env.memmap.data = straddle
        try:
            jobs = [decode_job(env, 0, 0x600, 0, [rng.randint(0, t)] * 3),
                    encode_job(env, 0, 0x601, 0, 4),
                    decode_job(env, 0, 0x602, 1, [rng.randint(0, env.profiles[1].t)] * 2),
                    encode_job(env, 0, 0x603, 1, 2),
                    decode_job(env, 0, 0x604, 0, [rng.randint(0, t)] * 5)]
        finally:
            env.memmap.data = alloc
        await self.run_jobs(0, jobs)
        await self.finish()
        mon = env.monitor
        errs = mon.burst_rule_errors()
        if errs:
            raise AssertionError(f"bursts against the AXI4 rules: {errs[:6]}")
        nb = env.mem.nb

        def split_at_page(bursts, ids):
            n = 0
            for b in bursts:
                end = (b.addr // nb + b.len + 1) * nb
                if b.id in ids and end % PAGE == 0 and b.len < 15:
                    n += 1
            return n
        rd = split_at_page(mon.ar, RS_COPY)
        wr = split_at_page(mon.aw, (WC_DATA,))
        env.logger.info(f"bursts shortened at a 4 KB boundary: {rd} reads, {wr} writes")
        if not rd or not wr:
            raise AssertionError(f"no read ({rd}) or no write ({wr}) burst ended short at a "
                                 f"4 KB boundary")
