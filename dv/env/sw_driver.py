"""Register-level driver that uses the engine as software would, with the offsets of
sw/ers_regs.h: identification, profile set-up and state polling, queue set-up (rings in host
memory, zeroed completion ring), submission (descriptors written into the ring, then one SQ
tail doorbell), and consumption of the completion ring by its phase bit with CQ head
doorbells. Every completion is handed to the scoreboard in ring order."""

from cocotb.triggers import ClockCycles

from env.regmap import R, p_reg, q_reg
from model.top_model import PKGC, QueueModel, profile_commit_ok


class DriverError(AssertionError):
    pass


class SwDriver:
    def __init__(self, dut, regs, sb, memmap, params, log):
        self.dut = dut
        self.regs = regs
        self.sb = sb
        self.memmap = memmap
        self.params = params
        self.log = log
        self.queues = {}
        self.polls = 0

    # -------------------------------------------------------------- identification, profiles
    async def identify(self):
        ident = await self.regs.rd(R["ERS_R_ID"])
        ver = await self.regs.rd(R["ERS_R_VERSION"])
        if ident != R["ERS_ID_VALUE"] or ver != R["ERS_VERSION_VALUE"]:
            raise DriverError(f"ID 0x{ident:08x} VERSION 0x{ver:08x}: not an Etna-RS engine")

    async def profile_state(self, p):
        v = await self.regs.rd(p_reg(p, R["ERS_P_STATE"]))
        return v & R["ERS_P_STATE_MASK"], v

    async def wait_profile_valid(self, p, max_cycles=20000):
        """Poll STATE until VALID; COMPUTING may be seen on the way, nothing else."""
        waited = 0
        while True:
            state, raw = await self.profile_state(p)
            if state == R["ERS_PS_VALID"]:
                return waited
            if state != R["ERS_PS_COMPUTING"]:
                raise DriverError(f"profile {p}: STATE 0x{raw:08x}, expected COMPUTING or VALID")
            if waited > max_cycles:
                raise DriverError(f"profile {p} still COMPUTING after {waited} core cycles")
            await ClockCycles(self.dut.core_clk, 50)
            waited += 50

    async def set_profile(self, p, prof, wait=True):
        """Write the fields and commit (answered OKAY whether or not the fields pass the
        profile unit's check). A commit that passes is polled until VALID when `wait`; one that
        fails must leave the profile INVALID. Returns whether the fields pass the check."""
        for off, val in (("ERS_P_FIELD", prof.field), ("ERS_P_N", prof.n), ("ERS_P_K", prof.k),
                         ("ERS_P_FCR", prof.fcr), ("ERS_P_PUNCT", prof.punct)):
            await self.regs.wr(p_reg(p, R[off]), val)
        await self.regs.wr(p_reg(p, R["ERS_P_COMMIT"]), 1)
        ok = profile_commit_ok(prof, self.params["T_MAX"])
        if not ok:
            state, raw = await self.profile_state(p)
            if state != R["ERS_PS_INVALID"]:
                raise DriverError(f"profile {p} commit of invalid fields {prof}: STATE "
                                  f"0x{raw:08x}, expected INVALID")
        elif wait:
            await self.wait_profile_valid(p)
        return ok

    # -------------------------------------------------------------- engine and queues
    async def enable(self, on=True):
        await self.regs.wr(R["ERS_R_CTRL"], R["ERS_CTRL_ENABLE"] if on else 0)

    async def setup_queue(self, q, sq_size=16, cq_size=16, weight=1, addr_ext=0, coal=0,
                          enable=True):
        sq = self.memmap.ring(sq_size * PKGC["DESC_BYTES"], 32, f"q{q} SQ")
        cq = self.memmap.ring(cq_size * PKGC["CPL_BYTES"], 16, f"q{q} CQ")
        sq |= addr_ext << 40
        cq |= addr_ext << 40
        self.sb.host_write(sq, bytes(sq_size * PKGC["DESC_BYTES"]))
        self.sb.host_write(cq, bytes(cq_size * PKGC["CPL_BYTES"]))
        qm = QueueModel(q, sq, sq_size, cq, cq_size)
        qm.addr_ext = addr_ext
        # The rings sit in the same 2^40-byte window as the job buffers: their address bits
        # 63:40 are the queue's address extension (the test memory ignores them).
        w = self.regs.wr
        await w(q_reg(q, R["ERS_Q_SQ_BASE_LO"]), sq & 0xFFFFFFFF)
        await w(q_reg(q, R["ERS_Q_SQ_BASE_HI"]), sq >> 32)
        await w(q_reg(q, R["ERS_Q_SQ_SIZE"]), sq_size)
        await w(q_reg(q, R["ERS_Q_CQ_BASE_LO"]), cq & 0xFFFFFFFF)
        await w(q_reg(q, R["ERS_Q_CQ_BASE_HI"]), cq >> 32)
        await w(q_reg(q, R["ERS_Q_CQ_SIZE"]), cq_size)
        await w(q_reg(q, R["ERS_Q_WEIGHT"]), weight)
        await w(q_reg(q, R["ERS_Q_ADDR_EXT"]), addr_ext)
        await w(q_reg(q, R["ERS_Q_COAL"]), coal)
        if enable:
            await w(q_reg(q, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ENABLE"])
        self.queues[q] = qm
        return qm

    async def submit(self, q, jobs):
        """Write the jobs' descriptors into the ring, then ring the SQ tail doorbell once."""
        qm = self.queues[q]
        if len(jobs) > qm.sq_free():
            raise DriverError(f"queue {q}: {len(jobs)} jobs, {qm.sq_free()} ring entries free")
        for job in jobs:
            idx = qm.push(job)
            self.sb.host_write(qm.desc_addr(idx), job.desc.pack())
            self.sb.expect_job(job)
        await self.regs.wr(q_reg(q, R["ERS_Q_SQ_TAIL"]), qm.sq_tail)

    async def poll(self, q):
        """Consume every completion whose phase bit is the current one; check each against the
        oldest outstanding job of the queue; write the CQ head doorbell once."""
        qm = self.queues[q]
        done = []
        self.polls += 1
        while True:
            raw = self.sb.mem.read(qm.cq_entry_addr(), PKGC["CPL_BYTES"])
            phase = raw[15] >> 7
            if phase != qm.phase:
                break
            if not qm.pending:
                self.sb._fail(f"queue {q}: completion at CQ index {qm.cq_head} with no job "
                              f"outstanding: {raw.hex()}")
            job = qm.pending[0]
            self.sb.check_completion(qm, job, raw)
            qm.sq_head = int.from_bytes(raw[4:6], "little")
            qm.pop()
            done.append(job)
        if done:
            await self.regs.wr(q_reg(q, R["ERS_Q_CQ_HEAD"]), qm.cq_head)
        return done

    async def run_until_done(self, queues=None, interval=200):
        """Poll until every submitted job of the queues has completed (the caller's watchdog
        bounds the wait)."""
        queues = list(self.queues) if queues is None else queues
        while any(self.queues[q].pending for q in queues):
            await ClockCycles(self.dut.core_clk, interval)
            for q in queues:
                if self.queues[q].pending:
                    await self.poll(q)

    def outstanding(self):
        return {q: [f"0x{j.tag:04x}" for j in qm.pending] for q, qm in self.queues.items()
                if qm.pending}

    async def check_idle(self):
        """Queues drained (SQ head = tail, CQ tail = software head, no entry beyond), engine
        STATUS idle."""
        errs = []
        for q, qm in self.queues.items():
            head = await self.regs.rd(q_reg(q, R["ERS_Q_SQ_HEAD"]))
            tail = await self.regs.rd(q_reg(q, R["ERS_Q_CQ_TAIL"]))
            if head != qm.sq_tail:
                errs.append(f"queue {q}: SQ_HEAD {head}, tail {qm.sq_tail}")
            if tail != qm.cq_head:
                errs.append(f"queue {q}: CQ_TAIL {tail}, software head {qm.cq_head}")
            raw = self.sb.mem.read(qm.cq_entry_addr(), PKGC["CPL_BYTES"])
            if raw[15] >> 7 == qm.phase:
                errs.append(f"queue {q}: extra completion at CQ index {qm.cq_head}: {raw.hex()}")
        st = await self.regs.rd(R["ERS_R_STATUS"])
        if not st & R["ERS_STATUS_IDLE"]:
            errs.append(f"STATUS 0x{st:08x}: engine not idle")
        if errs:
            raise DriverError("end of test: " + "; ".join(errs))
