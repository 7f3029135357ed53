"""Global registers through AxiLiteMaster: reset value and access type of every register (ID,
VERSION, CONFIG0/1 from the parameters, CTRL, STATUS, PACE_CTRL, PACE_STATUS, interrupt
registers, SCRATCH), W1C registers not set by writes of ones, interrupt outputs low, SLVERR on
unmapped addresses without side effects, and back-to-back (pipelined) reads and writes with the
responses in order."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import units_in_build
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import (RegCheckError, check_access, check_batch, check_irq_pins,
                            check_reset, check_slverr, settle_irq)
from env.regmap import R, global_regs, unmapped_addresses


@pyuvm.test()
class RegsGlobalTest(ErsBaseTest):
    budget_cycles = 300_000

    async def body(self):
        env = self.env
        regs = env.regs
        dut = env.dut
        specs = global_regs(env.params)
        by_name = {s.name: s for s in specs}

        # Reset values, interrupt outputs low.
        for spec in specs:
            await check_reset(regs, spec)
        await settle_irq(dut)
        check_irq_pins(dut, when="after reset")

        # Access types; the interrupt enables stay on while nothing is pending.
        for spec in specs:
            await check_access(regs, spec, env.rng)
        await regs.wr(R["ERS_R_IRQ_ENABLE"], by_name["IRQ_ENABLE"].mask)
        await regs.wr(R["ERS_R_CQ_IRQ_ENABLE"], by_name["CQ_IRQ_ENABLE"].mask)
        await settle_irq(dut)
        check_irq_pins(dut, when="with every enable set and nothing pending")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
        await regs.wr(R["ERS_R_CQ_IRQ_ENABLE"], 0)

        scratch = R["ERS_R_SCRATCH"]

        # SLVERR on unmapped addresses, and nothing else changed.
        await regs.wr(scratch, 0x600DF00D)
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0x1)
        for addr in unmapped_addresses(env.params):
            await check_slverr(regs, addr)
        if "dbg" not in units_in_build():
            # The monitor range and the debug window answer SLVERR until the monitor exists.
            for addr in (R["ERS_RANGE_MON"], R["ERS_RANGE_MON"] + 0xFFC, R["ERS_RANGE_WINDOW"],
                         0xFFFC):
                await check_slverr(regs, addr, "monitor (unit not built)")
        if await regs.rd(scratch) != 0x600DF00D or await regs.rd(R["ERS_R_IRQ_ENABLE"]) != 1:
            raise RegCheckError("an access to an unmapped address changed a global register")
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)

        # Back-to-back: writes then a read, reads of every register, mixed reads and writes,
        # and an unmapped address in the middle of a burst of reads.
        vals = [env.rng.getrandbits(32) for _ in range(8)]
        await check_batch(regs, [("w", scratch, v) for v in vals], [(None, OKAY)] * 8)
        if await regs.rd(scratch) != vals[-1]:
            raise RegCheckError("SCRATCH after pipelined writes is not the last write")
        ro = [s for s in specs if not s.volatile and s.access != "RW"]
        ops = [("r", s.addr) for s in ro] * 3
        await check_batch(regs, ops, [(s.reset, OKAY) for s in ro] * 3)
        ops, exp = [], []
        for i, v in enumerate(vals):
            ops += [("r", R["ERS_R_ID"]), ("w", scratch, v), ("r", R["ERS_R_VERSION"])]
            exp += [(R["ERS_ID_VALUE"], OKAY), (None, OKAY), (R["ERS_VERSION_VALUE"], OKAY)]
        await check_batch(regs, ops, exp)
        if await regs.rd(scratch) != vals[-1]:
            raise RegCheckError("SCRATCH after mixed pipelined accesses is not the last write")
        bad = unmapped_addresses(env.params)[0]
        ops = [("r", R["ERS_R_ID"]), ("r", bad), ("r", R["ERS_R_VERSION"]), ("w", bad, 1),
               ("w", scratch, 7), ("r", scratch)]
        await check_batch(regs, ops, [(R["ERS_ID_VALUE"], OKAY), (None, SLVERR),
                                      (R["ERS_VERSION_VALUE"], OKAY), (None, SLVERR),
                                      (None, OKAY), (None, OKAY)])
        await regs.wr(scratch, 0)
        await settle_irq(dut)
        check_irq_pins(dut, when="at the end")
