"""Reads outstanding: a three-copy combine-and-decode job with an erasure bitmap (every read
stream busy) and a long decode job; the memory accepts every AR and stops its R channel from
the first data AR until the engine issues no more, then answers with long R valid gaps. The
AXI monitor sees AXI_MAX_RD read bursts outstanding at once (16 in enterprise, 4 in boot),
never more (the bound protocol checker counts too), and both jobs complete with correct data
and records. The codewords are long enough for the read pacing's limit of three and a half
codewords to exceed AXI_MAX_RD bursts (RS(1023,991) where the shipped profile's are too short)."""

import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import RS_DESC
from env.stimulus import decode_job, stream_job
from model.top_model import Profile


@pyuvm.test()
class ReadsOutstandingTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        env.mem.set_read_queue(64)  # the memory accepts every AR the engine issues
        # The read pacing holds copy-0 bursts once three and a half codewords of the job being
        # read are between the read scheduler and the write port (data mover chapter): with R
        # stopped, copy 0 can have AXI_MAX_RD bursts outstanding only if those exceed them, so
        # where the shipped profile's codewords are too short the job uses RS(1023,991) in
        # GF(2^10), written into the last profile.
        pi = 0
        burst_bytes = 16 * env.mem.nb
        if 7 * env.profiles[0].cw_bytes < 2 * env.params["AXI_MAX_RD"] * burst_bytes:
            pi = env.params["N_PROFILES"] - 1
            env.profiles[pi] = Profile(1, 1023, 991)
            await env.drv.set_profile(pi, env.profiles[pi])
        t = env.profiles[pi].t
        n = 16  # copy 0 alone has more bursts than its slot cap
        jobs = [stream_job(env, 0, 0x610, pi, [rng.randint(0, t // 2) for _ in range(n)],
                           copies=3, erasures=[1] * n),
                decode_job(env, 0, 0x611, pi, [rng.randint(0, t) for _ in range(n)])]
        await env.drv.submit(0, jobs)
        # R stopped from the job's first data AR (the descriptors have been read by then) until
        # the engine issues no more: every burst it may have outstanding is then on AXI.
        mon = env.monitor
        while not any(b.id != RS_DESC for b in mon.ar):
            await RisingEdge(env.dut.core_clk)
        env.mem.set_stalls(prob=1.0, max_run=1, channels=("r",))
        quiet = 0
        while quiet < 300:
            n = len(mon.ar)
            await env.clk.core_cycles(10)
            quiet = quiet + 10 if len(mon.ar) == n else 0
        env.mem.set_stalls(prob=0.5, max_run=24, channels=("r",))
        await self.finish()
        want = env.params["AXI_MAX_RD"]
        got = env.monitor.max_rd
        per_id = env.monitor.max_rd_ids
        env.logger.info(f"most read bursts outstanding: {got} (AXI_MAX_RD {want}), per ARID "
                        f"{per_id}")
        if got != want:
            raise AssertionError(f"at most {got} read bursts outstanding seen (per ARID "
                                 f"{per_id}), expected {want}")
