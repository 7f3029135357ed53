"""A write error that fails a decode job while its status-record channel holds a burst of records
waiting for the AW arbiter (data mover chapter, "Failed jobs" and "Bypass": only the data
channel's beats pass from the writer straight to W; status and completion beats are always read
from their burst buffer, and the data mover's bound checker asserts it). The memory answers every
read 2 cycles after its AR and every write a fixed 20 to 40 cycles after its WLAST, so that the
first codeword's records are written into the status buffer, and their burst queued behind data
bursts, before the error's B response comes back. On queue 0, for each of those latencies, two
decode jobs of two codewords of profile 0 submitted together, each with its first data burst
answered SLVERR; a one-codeword decode job closes the test. Every failed job completes once with
the write-error status (SLVERR, data channel, write flag 1, counts zero), its output bytes each
as before or the model's; the last job is the model's to the byte; the whole memory is checked
at the end; the bound checkers stay silent (a failing assertion stops the simulation and fails
the test)."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import WC_DATA, check_completed, check_err_cause, write_areas
from env.regmap import R
from env.stimulus import decode_job
from model.top_model import error_outcome

B_LATENCIES = (30, 20, 24, 27, 33, 36, 40, 22, 38, 31, 29)


@pyuvm.test()
class StatusBypassTest(ErsBaseTest):
    budget_cycles = 400_000
    # Core cycles a round (two 2-codeword jobs) may take: about 1,200 at 4 symbols a cycle.
    round_budget = 10_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        drv = env.drv
        await self.bring_up(queues=(0,))
        env.mem.set_read_latency(2)
        t = env.profiles[0].t
        sl = int(AxiResp.SLVERR)
        jobs = []
        rules = []
        for i, lat in enumerate(B_LATENCIES):
            env.mem.set_write_latency(lat)
            pair = [decode_job(env, 0, 0x200 + 2 * i + k, 0,
                               [rng.randint(0, t) for _ in range(2)]) for k in range(2)]
            for job in pair:
                lo, hi = write_areas(job)[0][1:]
                rules.append(env.mem.add_error("w", lo, hi, sl, ids=WC_DATA))
                job.outcomes = [error_outcome("w", WC_DATA, sl)]
            env.watchdog.arm(self.round_budget,
                             f"{self.get_type_name()}: B latency {lat} cycles")
            await drv.submit(0, pair)
            await drv.run_until_done()
            jobs += pair
        env.mem.clear_errors()
        env.mem.set_write_latency(None)
        env.watchdog.arm(self.round_budget, f"{self.get_type_name()}: the job after the rounds")
        last = decode_job(env, 0, 0x2F0, 0, [rng.randint(0, t)])
        await drv.submit(0, [last])
        await self.finish()
        if any(r.hits != 1 for r in rules):
            raise AssertionError(f"error rules not hit once: {[r.hits for r in rules]}")
        check_completed(env, jobs + [last])
        await check_err_cause(env, R["ERS_ERR_JOB"], "after write errors")
