"""Descriptor checks at dispatch: bad opcode (0, 5, 15), codeword count 0, combine with a copy
count other than 2 or 3, a profile index past the table or of an INVALID profile each complete
with their error status (codewords, symbols and uncorrectable counts zero, no AXI error detail)
and move no data: the only AXI traffic is descriptor reads and completion writes. The jobs are
interleaved with valid decode jobs, which complete normally and in order; ERR_CAUSE.JOB and
IRQ_STATUS.ERROR are set, then cleared."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.regmap import R
from env.reg_checks import RegCheckError
from env.stimulus import decode_job
from model.top_model import OP_COMBINE, OP_DECODE, PKGC, Descriptor, JobExpect


@pyuvm.test()
class DescChecksTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        await self.bring_up()
        npf = env.params["N_PROFILES"]
        prof0 = env.profiles[0]
        dst = env.memmap.data(64, "bad-descriptor destination")
        bad = [(0, 0, 1, 0, PKGC["CPL_BAD_OPCODE"]), (5, 0, 1, 0, PKGC["CPL_BAD_OPCODE"]),
               (15, 0, 1, 0, PKGC["CPL_BAD_OPCODE"]), (OP_DECODE, 0, 0, 0, PKGC["CPL_BAD_COUNT"]),
               (OP_COMBINE, 0, 1, 1, PKGC["CPL_BAD_COPIES"]),
               (OP_COMBINE, 0, 1, 0, PKGC["CPL_BAD_COPIES"])]
        if npf < 8:
            bad.append((OP_DECODE, npf, 1, 0, PKGC["CPL_BAD_PROFILE"]))
        invalid = [p for p in range(npf) if p not in env.profiles]
        if invalid:
            bad.append((OP_DECODE, invalid[0], 1, 0, PKGC["CPL_BAD_PROFILE"]))
        jobs = []
        for i, (op, prof, count, copies, status) in enumerate(bad):
            tag = 0x500 + i
            desc = Descriptor(op, prof, count, tag, src0=dst, src1=dst, dst=dst, copies=copies)
            jobs.append(JobExpect(queue=0, tag=tag, desc=desc, prof=prof0, status=status))
            jobs.append(decode_job(env, 0, 0x580 + i, 0, [env.rng.randint(0, prof0.t)]))
        await self.run_jobs(0, jobs)
        await self.finish()
        nb = env.params["AXI_DW"] // 8
        touched = [f"{kind} ID {b.id} 0x{b.addr:x}" for kind, lst in (("AR", env.monitor.ar),
                                                                    ("AW", env.monitor.aw))
                   for b in lst
                   if (b.addr // nb) * nb < dst + 64 and (b.addr // nb + b.len + 1) * nb > dst]
        if touched:
            raise AssertionError(f"refused descriptors moved data: {touched[:4]}")
        cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
        irq = await env.regs.rd(R["ERS_R_IRQ_STATUS"])
        if not cause & R["ERS_ERR_JOB"] or not irq & R["ERS_IRQ_ERROR"]:
            raise RegCheckError(f"after error completions: ERR_CAUSE 0x{cause:x}, IRQ_STATUS "
                                f"0x{irq:x}; JOB and ERROR expected")
        await env.regs.wr(R["ERS_R_ERR_CAUSE"], R["ERS_ERR_JOB"])
        await env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_ERROR"])
        if await env.regs.rd(R["ERS_R_ERR_CAUSE"]) or await env.regs.rd(R["ERS_R_IRQ_STATUS"]):
            raise RegCheckError("ERR_CAUSE / IRQ_STATUS not cleared")
