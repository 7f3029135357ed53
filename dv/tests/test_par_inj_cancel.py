"""RAM parity injection control (register map chapter, PAR_INJ): a read returns the last value
written with ARM as 0; an injection loaded with ARM and a COUNT, then loaded again with COUNT 0
before any write into that RAM, is cancelled: jobs on both queues then run through every RAM
(reorder buffer, write burst buffers, codeword buffer) with exact data, records and completions,
no parity report (every PAR_ERR counter 0), PAR_CAPTURE not valid and ERR_CAUSE.PARITY clear."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase
from env.parity import PAR, PARITY
from env.regmap import M, R


@pyuvm.test()
class ParInjCancelTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        env = self.env
        case = ParityCase(self)
        await case.setup()
        par = case.par
        errs = []
        for ram in ("WBUF_DATA", "CBUF", "ROB"):
            await par.arm(PAR[ram], count=3, all_bytes=True)
            got = await env.regs.rd(M["R_PAR_INJ"])
            want = PAR[ram] | 1 << M["PINJ_ALL_BIT"] | 3 << M["PINJ_COUNT_LSB"]
            if got != want:
                errs.append(f"PAR_INJ reads 0x{got:08x} after an arm of {ram}, expected "
                            f"0x{want:08x} (ARM reads 0)")
            await par.cancel(PAR[ram])
        await env.drv.submit(0, [case.dec(0, 0x190, 2), case.enc(0, 0x191, 1)])
        await case.others()
        await self.finish()
        got = await par.snap_counters()
        if any(got):
            errs.append(f"PAR_ERR counters {got} after cancelled injections")
        cap = await par.capture()
        cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
        if cap["valid"] or cause & PARITY:
            errs.append(f"PAR_CAPTURE 0x{cap['raw']:08x}, ERR_CAUSE 0x{cause:x}: no parity "
                        f"error expected")
        if errs:
            raise AssertionError("; ".join(errs))
