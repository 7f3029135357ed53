"""Byte and half-word writes to a register as a processor issues them: AWADDR is the byte
address of the first byte written (address bits 1:0 not zero except for lane 0) and WSTRB
selects the bytes; the register takes exactly those bytes and answers OKAY."""

import pyuvm

from env.base_test import ErsBaseTest
from env.reg_agent import OKAY
from env.reg_checks import RegCheckError
from env.regmap import R


@pyuvm.test()
class RegsStrobeTest(ErsBaseTest):
    budget_cycles = 100_000

    async def body(self):
        regs = self.env.regs
        scratch = R["ERS_R_SCRATCH"]
        await regs.wr(scratch, 0x11223344)
        errs = []
        for strb, value, want in ((0x1, 0xAAAAAAAA, 0x112233AA), (0x2, 0xBBBBBBBB, 0x1122BBAA),
                                  (0xC, 0xCCDDEEFF, 0xCCDDBBAA), (0x6, 0x00EEDD00, 0xCCEEDDAA),
                                  (0x8, 0x77000000, 0x77EEDDAA)):
            await regs.wr(scratch, 0x11223344) if strb == 0x1 else None
            resp = await regs.write(scratch, value, strb)
            got = await regs.rd(scratch)
            lane = (strb & -strb).bit_length() - 1
            if resp != OKAY or got != want:
                errs.append(f"write of 0x{value:08x} at AWADDR 0x{scratch + lane:04x} with WSTRB "
                            f"{strb:04b}: response {resp}, SCRATCH 0x{got:08x}, expected OKAY "
                            f"and 0x{want:08x}")
                await regs.wr(scratch, want)  # continue from the expected state
        await regs.wr(scratch, 0)
        if errs:
            raise RegCheckError("; ".join(errs))
