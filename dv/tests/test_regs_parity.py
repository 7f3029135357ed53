"""RAM parity registers (register map chapter; Architecture, "RAM parity"):
  * after reset PAR_CAPTURE, PAR_INJ, ERR_CAUSE and the counters PAR_ERR[r] (96+r, both
    halves, and the rest of the counter area up to 0x37FF) read zero; PAR_CAPTURE ignores
    writes; PAR_INJ returns the last value written in RAM, ALL and COUNT, with ARM and the
    unused bits as 0; a write of ERR_CAUSE.PARITY does not set it;
  * through the trace RAM, which a window read uses and which fails no job: a PAR_INJ write
    without ARM, a load for a RAM number that does not exist, and a load cancelled by COUNT = 0
    leave every trace entry clean (word 1 bit 15 PERR clear), ERR_CAUSE and PAR_CAPTURE zero;
    COUNT = 2 fails the first two entries written: each reads back with PERR, the other
    entries without; ERR_CAUSE.PARITY (alone: the job completes OK) and IRQ_STATUS.ERROR are
    set, irq_error rises with IRQ_ENABLE.ERROR, PAR_CAPTURE holds VALID, RAM 8 and the word
    address of the first failing entry read (entry 1, read before entry 0), and PAR_ERR[8]
    counts the two reports, the other PAR_ERR[r] zero; clearing ERR_CAUSE.PARITY clears
    PAR_CAPTURE.VALID; a one-shot ALL injection then fails the next entry written, captured
    with its address.
Every job is an encode job of one codeword, checked by the scoreboard."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units
from env.reg_agent import OKAY
from env.reg_checks import Collect, settle_irq
from env.regmap import (PAR_INJ_MASK, M, R, cnt_addr, cnt_index, mbit, par_capture, par_inj,
                        trace_addr)
from env.stimulus import encode_job

TRACE = R["ERS_PAR_TRACE"]
PERR = 1 << R["ERS_TRC_PERR_BIT"]


@pyuvm.test()
class RegsParityTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units("regs", "dbg", *ENCODE_UNITS)
        env = self.env
        self.regs = env.regs
        self.col = Collect()
        self.idx = cnt_index(env.params)
        self.tag = 0x700
        await self.registers()
        await self.trace_path()
        self.col.done()
        await self.finish()

    def err(self, msg):
        self.col.errs.append(msg)

    async def expect(self, addr, want, what):
        v, resp = await self.regs.read(addr)
        if resp != OKAY or v != want:
            self.err(f"{what} (0x{addr:04x}): 0x{v:08x} response {resp}, expected "
                     f"0x{want:08x} OKAY")
        return v

    async def par_counters(self, want, what):
        """Snapshot, then PAR_ERR[r] (both halves) against want {r: count} (others 0)."""
        await self.regs.wr(M["R_MON_CTRL"], mbit("MON_SNAP_BIT"))
        for r in range(R["ERS_N_PAR_RAMS"]):
            i = self.idx[f"PAR_ERR{r}"]
            await self.expect(cnt_addr(i), want.get(r, 0), f"{what}: PAR_ERR[{r}]")
            await self.expect(cnt_addr(i, True), 0, f"{what}: PAR_ERR[{r}] bits 47:32")

    # -------------------------------------------------------------- register level
    async def registers(self):
        regs = self.regs
        cap, inj, cause = R["ERS_R_PAR_CAPTURE"], R["ERS_R_PAR_INJ"], R["ERS_R_ERR_CAUSE"]
        await self.expect(cap, 0, "PAR_CAPTURE after reset")
        await self.expect(inj, 0, "PAR_INJ after reset")
        await self.expect(cause, 0, "ERR_CAUSE after reset")
        for r in range(R["ERS_N_PAR_RAMS"]):
            i = self.idx[f"PAR_ERR{r}"]
            await self.expect(cnt_addr(i), 0, f"PAR_ERR[{r}] after reset")
            await self.expect(cnt_addr(i, True), 0, f"PAR_ERR[{r}] bits 47:32 after reset")
        for addr in (cnt_addr(R["ERS_CNT_PAR"] + R["ERS_N_PAR_RAMS"]),
                     cnt_addr(M["N_CNT_SLOTS"] - 1, True), cnt_addr(M["N_CNT_SLOTS"]), 0x37FC):
            await self.expect(addr, 0, "counter area past the parity counters")
        # PAR_CAPTURE is read-only.
        for pattern in (0xFFFFFFFF, 0x800F1234):
            resp = await regs.write(cap, pattern)
            if resp != OKAY:
                self.err(f"write of PAR_CAPTURE answered {resp}, expected OKAY")
            await self.expect(cap, 0, f"PAR_CAPTURE after a write of 0x{pattern:08x}")
        # PAR_INJ: RAM, ALL and COUNT read back, ARM and the other bits read 0. The values
        # written with ARM load RAM 15 (no RAM) or COUNT 0 (nothing pending to cancel).
        mask = PAR_INJ_MASK
        for v in (0x7FFFFFFF, par_inj(R["ERS_PAR_CBUF"], 0x5A, True, arm=False),
                  par_inj(15, 0xFF, True), par_inj(TRACE, 0, False), 0x00A5_0003,
                  par_inj(R["ERS_PAR_ROB"], 0x81, False, arm=False) | 0x7E00_FEF0):
            resp = await regs.write(inj, v)
            if resp != OKAY:
                self.err(f"write of PAR_INJ 0x{v:08x} answered {resp}")
            await self.expect(inj, v & mask, f"PAR_INJ after a write of 0x{v:08x}")
        await regs.wr(inj, 0)
        await self.expect(inj, 0, "PAR_INJ written back to 0")
        # ERR_CAUSE.PARITY is W1C: a write of one does not set it.
        await regs.wr(cause, R["ERS_ERR_PARITY"])
        await self.expect(cause, 0, "ERR_CAUSE after a write of PARITY")
        await self.expect(cap, 0, "PAR_CAPTURE after a write of ERR_CAUSE.PARITY")
        await self.par_counters({}, "no traffic")

    # -------------------------------------------------------------- the trace RAM
    async def job(self):
        env = self.env
        self.tag += 1
        await self.run_jobs(0, [encode_job(env, 0, self.tag, 0, 1)])

    async def trace_ptr(self):
        return (await self.regs.rd(M["R_TRC_STATUS"])) & 0xFFFF

    async def entries_clean(self, entries, what):
        for i in entries:
            w1 = await self.regs.rd(trace_addr(i, 1))
            if w1 & PERR:
                self.err(f"{what}: trace entry {i} reads with PERR (word 1 0x{w1:08x})")

    async def no_error(self, what):
        await settle_irq(self.env.dut)
        await self.expect(R["ERS_R_ERR_CAUSE"], 0, f"ERR_CAUSE {what}")
        await self.expect(R["ERS_R_PAR_CAPTURE"], 0, f"PAR_CAPTURE {what}")

    async def trace_path(self):
        env = self.env
        regs = self.regs
        dut = env.dut
        inj, cap = R["ERS_R_PAR_INJ"], R["ERS_R_PAR_CAPTURE"]
        cause, irq = R["ERS_R_ERR_CAUSE"], R["ERS_R_IRQ_STATUS"]
        depth = env.params["TRACE_DEPTH"]
        await self.bring_up(sq_size=8, cq_size=8)
        await regs.wr(M["R_TRC_CTRL"], mbit("TRC_ENABLE_BIT") | 0xFE << M["TRC_MASK_LSB"])

        # Nothing loaded: PAR_INJ written without ARM, a load for RAM 15.
        await regs.wr(inj, par_inj(TRACE, 3, True, arm=False))
        await regs.wr(inj, par_inj(15, 3, True))
        await self.job()
        n = await self.trace_ptr()
        if n < 2:
            self.err(f"an encode job wrote {n} trace entries, at least 2 expected")
        await self.entries_clean(range(n), "PAR_INJ without ARM or for RAM 15")
        await self.no_error("after PAR_INJ without ARM or for RAM 15")
        # A load cancelled by COUNT = 0.
        await regs.wr(M["R_TRC_CLEAR"], mbit("TRC_CLEAR_BIT"))
        await regs.wr(inj, par_inj(TRACE, 3, True))
        await regs.wr(inj, par_inj(TRACE, 0, False))
        await self.job()
        n = await self.trace_ptr()
        await self.entries_clean(range(n), "after a cancelled injection")
        await self.no_error("after a cancelled injection")
        await self.par_counters({}, "after the cancelled injection")

        # COUNT = 2: the first two entries written fail.
        await regs.wr(M["R_TRC_CLEAR"], mbit("TRC_CLEAR_BIT"))
        await regs.wr(R["ERS_R_IRQ_ENABLE"], R["ERS_IRQ_ERROR"])
        await regs.wr(inj, par_inj(TRACE, 2, False))
        await self.expect(inj, par_inj(TRACE, 2, False, arm=False), "PAR_INJ after a load")
        await self.job()
        n = await self.trace_ptr()
        if n < 2:
            self.err(f"an encode job wrote {n} trace entries, at least 2 expected")
        for i in (1, 0):
            w1 = await regs.rd(trace_addr(i, 1))
            if not w1 & PERR:
                self.err(f"trace entry {i}, written with inverted parity, reads without PERR "
                         f"(word 1 0x{w1:08x})")
        await self.entries_clean(range(2, n), "after the two injected entries")
        await settle_irq(dut)
        await self.expect(cause, R["ERS_ERR_PARITY"], "ERR_CAUSE after two trace parity errors")
        await self.expect(irq, R["ERS_IRQ_ERROR"], "IRQ_STATUS after two trace parity errors")
        if int(dut.irq_error.value) != 1:
            self.err("irq_error low after a parity error with IRQ_ENABLE.ERROR set")
        await self.expect(cap, par_capture(TRACE, 1), "PAR_CAPTURE: entry 1 read first")
        await self.par_counters({TRACE: 2}, "two trace entries read with PERR")
        # Clearing ERR_CAUSE.PARITY clears PAR_CAPTURE.VALID.
        await regs.wr(cause, R["ERS_ERR_PARITY"])
        await regs.wr(irq, R["ERS_IRQ_ERROR"])
        await self.expect(cause, 0, "ERR_CAUSE after its clear")
        v, resp = await regs.read(cap)
        if resp != OKAY or v >> R["ERS_PARCAP_VALID_BIT"] & 1:
            self.err(f"PAR_CAPTURE after the clear of ERR_CAUSE.PARITY: 0x{v:08x} response "
                     f"{resp}, expected VALID clear, OKAY")
        await settle_irq(dut)
        if int(dut.irq_error.value) != 0:
            self.err("irq_error high after ERR_CAUSE and IRQ_STATUS were cleared")

        # One-shot ALL: the next entry written fails, captured with its address.
        first = await self.trace_ptr()
        await regs.wr(inj, par_inj(TRACE, 1, True))
        await self.job()
        n = await self.trace_ptr()
        w1 = await regs.rd(trace_addr(first, 1))
        if not w1 & PERR:
            self.err(f"trace entry {first} (one-shot ALL) reads without PERR (0x{w1:08x})")
        later = [(first + j) % depth for j in range(1, (n - first) % depth)]
        await self.entries_clean(later, "after the one-shot ALL entry")
        await settle_irq(dut)
        await self.expect(cause, R["ERS_ERR_PARITY"], "ERR_CAUSE after the one-shot ALL")
        await self.expect(cap, par_capture(TRACE, first), "PAR_CAPTURE after the one-shot ALL")
        await self.par_counters({TRACE: 1}, "one trace entry read with PERR")
        await regs.wr(cause, R["ERS_ERR_PARITY"])
        await regs.wr(irq, R["ERS_IRQ_ERROR"])
        await regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
        await regs.wr(M["R_TRC_CTRL"], M["TRC_CTRL_RESET"])
