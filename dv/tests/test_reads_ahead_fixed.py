"""Reads outstanding at the shipped profile (RS(255,239) in enterprise, RS(255,247) in boot)
with a fixed read-ahead allowance at the cap (PACE_CTRL.FIXED = 1, BYTES = AXI_MAX_RD x 16 x
AXI_DW/8 from CONFIG1; Architecture, "Read-ahead allowance"): the limit of the job being read is
then K codewords plus what AXI_MAX_RD bursts hold, so copy 0 alone may have more bursts in
flight than the reads outstanding. A three-copy combine-and-decode job with an erasure bitmap
(every read stream busy) and a long decode job; the memory accepts every AR and stops its R
channel from the first data AR until the engine issues no more, then answers with long R valid
gaps. The AXI monitor sees AXI_MAX_RD read bursts outstanding at once, never more,
PACE_STATUS.ALLOW reads the cap, and both jobs complete with correct data and records."""

import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import RS_DESC
from env.regmap import R, field
from env.stimulus import decode_job, stream_job


@pyuvm.test()
class ReadsAheadFixedTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        regs = env.regs
        await self.bring_up()
        c1 = await regs.rd(R["ERS_R_CONFIG1"])
        cap = field(c1, "CONFIG1_AXI_MAX_RD") * 16 * field(c1, "CONFIG1_AXI_BYTES")
        await regs.wr(R["ERS_R_PACE_CTRL"], R["ERS_PACE_FIXED"] | cap)
        env.mem.set_read_queue(64)  # the memory accepts every AR the engine issues
        pi = 0
        t = env.profiles[pi].t
        n = 16  # copy 0 alone has more bursts than its slot cap
        jobs = [stream_job(env, 0, 0x620, pi, [rng.randint(0, t // 2) for _ in range(n)],
                           copies=3, erasures=[1] * n),
                decode_job(env, 0, 0x621, pi, [rng.randint(0, t) for _ in range(n)])]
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
        allow = field(await regs.rd(R["ERS_R_PACE_STATUS"]), "PACE_ALLOW")
        env.mem.set_stalls(prob=0.5, max_run=24, channels=("r",))
        await self.finish()
        want = env.params["AXI_MAX_RD"]
        got = env.monitor.max_rd
        per_id = env.monitor.max_rd_ids
        env.logger.info(f"most read bursts outstanding: {got} (AXI_MAX_RD {want}), per ARID "
                        f"{per_id}; PACE_STATUS.ALLOW {allow} with R stopped (cap {cap})")
        errs = []
        if got != want:
            errs.append(f"at most {got} read bursts outstanding seen (per ARID {per_id}), "
                        f"expected {want}")
        if allow != cap:
            errs.append(f"PACE_STATUS.ALLOW {allow} with FIXED and BYTES {cap}, expected {cap}")
        if errs:
            raise AssertionError("; ".join(errs))
