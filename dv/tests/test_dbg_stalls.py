"""Stall counters where the specification predicts them exactly, beyond the CYCLES bound: the
memory never stalls (AXI ready high, no valid gaps), one queue, GF(2^8) shipped profile 0,
whose decoded beat of P bytes fits one AXI beat in both configurations.
  * idle period (no job): every stall counter (STALL_PACK .. STALL_ENC) and HALT_CYCLES is 0;
  * one isolated decode codeword with two errors: nothing is in front of it in any unit, and
    every unit takes a beat or a codeword while it has room, so no boundary up to the codeword
    buffer holds a valid output: STALL_PACK, STALL_SYN, STALL_ERA, STALL_KES, STALL_CSEE and
    STALL_ENC are 0, and STALL_WRITE is 0 (the memory takes every W beat);
  * the same codeword halted (HALT_CTRL.ANY) and resumed after at least 400 cycles: the release
    gate holds the codeword buffer's first beat for the whole halt, so STALL_CBUF counts the
    halt: |STALL_CBUF - HALT_CYCLES| <= 8 (the gate's wait of two cycles after the decision,
    the halt's tap delays and the first beat's arrival at the gate), HALT_CYCLES covers the
    hold (at least 400), and the upstream stall counters stay 0.
Every period's codeword is written corrected (scoreboard)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.dbg_traffic import codeword_plan, decode_era_job
from model.dbg_model import STALL_COUNTERS

UPSTREAM = ("STALL_PACK", "STALL_SYN", "STALL_ERA", "STALL_KES", "STALL_CSEE", "STALL_ENC")
HALT_HOLD = 400
CBUF_SLACK = 8


class StallCheckError(AssertionError):
    pass


@pyuvm.test()
class DbgStallsTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        await fast_registers(env)
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        env.mem.set_stalls(prob=0.0)
        mon = MonitorAccess(env)
        prof = env.profiles[0]
        names = list(STALL_COUNTERS) + ["HALT_CYCLES", "CYCLES"]
        errs = []

        async def period(what):
            await mon.snap()
            got = await mon.read_counters(names)
            env.logger.info(f"{what}: " + ", ".join(f"{n} {got[n]}" for n in names))
            return got

        await mon.snap()
        await env.clk.core_cycles(1000)
        got = await period("idle")
        for n in list(STALL_COUNTERS) + ["HALT_CYCLES"]:
            if got[n]:
                errs.append(f"idle period: {n} = {got[n]}")
        if got["CYCLES"] < 1000:
            errs.append(f"idle period: CYCLES {got['CYCLES']} for at least 1000 cycles")

        job = decode_era_job(env, 0, 0x5100, 0, [codeword_plan(rng, prof, 2, 0)], bitmap=False)
        await env.drv.submit(0, [job])
        await env.drv.run_until_done([0], interval=100)
        got = await period("isolated codeword")
        for n in UPSTREAM + ("STALL_WRITE", "HALT_CYCLES"):
            if got[n]:
                errs.append(f"isolated codeword: {n} = {got[n]}")

        job = decode_era_job(env, 0, 0x5101, 0, [codeword_plan(rng, prof, 2, 0)], bitmap=False)
        await mon.halt_arm(any_cw=True)
        await env.drv.submit(0, [job])
        waited = 0
        while not (await mon.halt_status())["halted"]:
            await env.clk.core_cycles(50)
            waited += 50
            if waited > 20000:
                raise StallCheckError("no halt within 20000 cycles")
        await env.clk.core_cycles(HALT_HOLD)
        await mon.halt_resume()
        await env.drv.run_until_done([0], interval=100)
        got = await period("halted codeword")
        for n in UPSTREAM + ("STALL_WRITE",):
            if got[n]:
                errs.append(f"halted codeword: {n} = {got[n]}")
        if got["HALT_CYCLES"] < HALT_HOLD:
            errs.append(f"HALT_CYCLES {got['HALT_CYCLES']} for a hold of {HALT_HOLD} cycles")
        if abs(got["STALL_CBUF"] - got["HALT_CYCLES"]) > CBUF_SLACK:
            errs.append(f"STALL_CBUF {got['STALL_CBUF']} against HALT_CYCLES "
                        f"{got['HALT_CYCLES']} (slack {CBUF_SLACK})")
        if errs:
            raise StallCheckError(f"{len(errs)} mismatches: " + "; ".join(errs))
        await self.finish()
        await normal_clocks(env)
