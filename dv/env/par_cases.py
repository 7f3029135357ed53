"""Scenarios of the RAM parity tests (Architecture, "RAM parity" and "Errors"; the memory
formats chapter, completion status PARITY; the register map chapter). Each test file runs one
case of ParityCase on queue 0 (the job J whose word fails, and a job J2 behind it) and the last
queue (other traffic):

  * before the injection, the other queue runs a decode and an encode job to completion, so
    that the RAM is idle and the next writes into it are J's;
  * PAR_INJ is armed with COUNT 1 (RAM r's wrappers invert the parity of their next write) at
    a point where that write is one J reads back and uses (each case says which), then J runs;
    traffic that cannot write into that RAM (encode jobs for the decoder's RAMs and the record
    channel) runs beside J, and other decode and encode jobs follow once the failing write is
    seen to have happened at the ports (or J has completed, where the ports cannot show it);
  * J completes once with status PARITY, the RAM in bits 115:112, counts zero, its output
    bytes each as before or the model's (model: parity_outcome); every other job's bytes,
    records and completion are the model's (scoreboard), and the whole memory at the end;
  * PAR_ERR[r] = 1 and every other RAM's counter 0, PAR_CAPTURE valid with RAM r,
    ERR_CAUSE.PARITY and .JOB, IRQ_STATUS.ERROR and irq_error; clearing the cause clears the
    capture (check_parity_report).
Jobs are small (one to three codewords of profile 0) so that the tests stay short."""

import cocotb
from cocotb.triggers import ClockCycles

from env.dbg_access import MonitorAccess
from env.err_tools import (RS_COPY, RS_DESC, WC_CPL, WC_DATA, WC_STATUS, abort_queue,
                           check_completed, mark_abort_window, reenable_queue)
from env.parity import (PAR, ParityAccess, ReadGate, check_parity_report, first_r_after,
                        wait_until)
from env.regmap import M, R, q_reg, trace_addr
from env.stimulus import decode_job, encode_job, stream_job
from model.top_model import (CPL_ABORTED, CPL_PARITY, PKGC, Completion, Outcome,
                             completion_mismatch, parity_outcome,
                             parity_ram)


# The descriptor prefetch array (queue manager chapter, "Descriptor prefetch"): PF_DEPTH
# entries a queue of PF_ENTRY_BITS bits; larger than RAM_FLOP_BITS (enterprise, wide) it is one
# RAM word an entry, else (boot) one flip-flop array per beat position and one for the state.
PF_DEPTH = 4
PF_ENTRY_BITS = 269
RAM_FLOP_BITS = 4096


# Cases of the completion entry that is half a bus beat (ParityCase.cpl_half_beat): the entry's
# byte offset in its beat and whether PAR_INJ inverts every byte's parity (ALL) or byte 0's.
CPL_HALF_CASES = ((0, False), (16, False), (16, True), (0, True))


def prefetch_one_word(params):
    """Whether the configuration's prefetch array stores each entry as one RAM word."""
    return params["N_QUEUES"] * PF_DEPTH * PF_ENTRY_BITS > RAM_FLOP_BITS


class ParityCase:
    def __init__(self, test):
        self.test = test
        self.env = test.env
        self.errs = []
        self.jobs = []

    # -------------------------------------------------------------- jobs
    def dec(self, q, tag, n):
        t = self.env.profiles[0].t
        job = decode_job(self.env, q, tag, 0, [self.env.rng.randint(1, t) for _ in range(n)])
        self.jobs.append(job)
        return job

    def enc(self, q, tag, n):
        job = encode_job(self.env, q, tag, 0, n)
        self.jobs.append(job)
        return job

    def dec_era(self, q, tag, n):
        """A decode job with an erasure bitmap: one erasure and up to t-1 errors a codeword
        (correctable)."""
        t = self.env.profiles[0].t
        rng = self.env.rng
        job = stream_job(self.env, q, tag, 0, [rng.randint(0, t - 1) for _ in range(n)],
                         erasures=[1] * n)
        self.jobs.append(job)
        return job

    async def setup(self):
        env = self.env
        self.q1 = env.params["N_QUEUES"] - 1
        await self.test.bring_up(queues=(0, self.q1))
        self.par = ParityAccess(env)
        await self.par.start()
        # Before the injection: other traffic, finished, so that the RAM is idle at the arm.
        await env.drv.submit(self.q1, [self.dec(self.q1, 0x300, 2), self.enc(self.q1, 0x301, 2)])
        await env.drv.run_until_done()

    async def others(self, decode=True):
        """Traffic after (or beside) J: the other queue's jobs."""
        q1 = self.q1
        base = 0x310 + 4 * sum(1 for j in self.jobs if j.queue == q1)
        lst = [self.enc(q1, base + 1, 2)]
        if decode:
            lst = [self.dec(q1, base, 2)] + lst + [self.dec(q1, base + 2, 1)]
        await self.env.drv.submit(q1, lst)

    def desc_addr(self, job):
        return self.env.drv.queues[job.queue].desc_addr(job.sq_index) % self.env.mem.size

    async def end(self, rams, **kw):
        await self.test.finish()
        check_completed(self.env, self.jobs)
        self.errs += await check_parity_report(self.env, self.par, rams, **kw)
        if self.errs:
            raise AssertionError(f"{len(self.errs)} mismatches: " + "; ".join(self.errs))

    def expect_parity(self, job, rams, tag=None):
        job.outcomes = [parity_outcome(r, tag) for r in rams]

    def check_records_dropped(self, job, first):
        """Records of codewords `first`.. of a job failed in codeword `first` are never written
        (Architecture, "RAM parity": the codeword's record is dropped with the job's, so it is
        never reported correct; a discarded codeword's record never reaches memory): no W beat
        of the status channel strobes a byte of them."""
        size = self.env.mem.size
        lo = (job.rec_addr + 8 * first) % size
        hi = (job.rec_addr + 8 * job.desc.count) % size
        for b in self.env.monitor.w:
            if b.id != WC_STATUS or not b.strb:
                continue
            blo = b.lo % size
            if any(b.strb >> i & 1 and lo <= blo + i < hi for i in range(self.env.mem.nb)):
                self.errs.append(f"job 0x{job.tag:04x}: W beat in cycle {b.cycle} strobes a "
                                 f"status record of codeword {first} or later")
                return

    def check_no_traffic(self, job):
        mon = self.env.monitor
        if mon.r_beat_with(job.src, RS_COPY[0]) or any(
                b.id == WC_DATA and job.dst <= b.lo % self.env.mem.size < job.dst + 16
                for b in mon.w):
            self.errs.append(f"job 0x{job.tag:04x}: data traffic for a descriptor whose "
                             f"prefetch entry failed")

    # -------------------------------------------------------------- cases
    async def rob_data(self, cw=0):
        """Reorder buffer, data stream: the test memory holds back J's first copy-0 R beat of
        codeword `cw` (the first beat wholly inside it) inside its read process, after every
        earlier beat (J's descriptor, its earlier codewords) was delivered; PAR_INJ is armed
        then, so the next write into the reorder buffer is that beat, which is delivered to the
        packer (used). No status record of codeword `cw` or later is written (the discarded
        codewords' records never reach memory)."""
        env = self.env
        await self.setup()
        j = self.dec(0, 0x100, 3)
        j2 = self.dec(0, 0x101, 1)
        self.expect_parity(j, [PAR["ROB"]])
        nb = env.mem.nb
        cwb = j.prof.cw_bytes
        start = j.src + cw * cwb
        word = -(-start // nb) * nb
        gate = ReadGate(env)
        gate.hold(RS_COPY[0], word)
        await env.drv.submit(0, [j])
        await gate.wait_held()
        _, armed = await self.par.arm(PAR["ROB"])
        gate.release()
        await wait_until(env, lambda: first_r_after(env.monitor, armed) is not None,
                         "the held R beat")
        b = first_r_after(env.monitor, armed)
        if b.id != RS_COPY[0] or b.lo % env.mem.size != word:
            raise AssertionError(f"the first R beat after the arm is id {b.id} at 0x{b.lo:x}, "
                                 f"not the held copy-0 beat at 0x{word:x}")
        await env.drv.submit(0, [j2])
        await self.others()
        await self.test.finish()
        self.check_records_dropped(j, cw)
        await self.end([PAR["ROB"]])

    async def rob_desc(self):
        """Reorder buffer, descriptor stream: armed with the engine idle, so the next write
        into the reorder buffer is the first beat of J's descriptor; J completes as a failed
        fetch does (tag 0) with status PARITY and no data traffic; J2 behind it in the queue
        runs normally."""
        env = self.env
        await self.setup()
        j = self.dec(0, 0x110, 2)
        j2 = self.dec(0, 0x111, 1)
        self.expect_parity(j, [PAR["ROB"]], tag=0)
        _, armed = await self.par.arm(PAR["ROB"])
        await env.drv.submit(0, [j])
        da = self.desc_addr(j)
        await wait_until(env, lambda: env.monitor.r_beat_with(da + 31, RS_DESC, armed),
                         "J's descriptor read")
        await env.drv.submit(0, [j2])
        await self.others()
        await self.test.finish()
        self.check_no_traffic(j)
        await self.end([PAR["ROB"]])

    async def wbuf_rec(self):
        """Write burst buffer of the status records: armed with the engine idle, so that the
        next write into the buffer is J's first status record (status beats are always read
        from their buffer: data mover chapter, "RAM parity"); the beat is read for W and goes
        out with WSTRB = 0, seen at the port before other decode traffic is submitted. Encode
        jobs, which write no status records, run beside J."""
        env = self.env
        await self.setup()
        j = self.dec(0, 0x120, 3)
        j2 = self.dec(0, 0x121, 1)
        self.expect_parity(j, [PAR["WBUF_REC"]])
        _, armed = await self.par.arm(PAR["WBUF_REC"])
        await env.drv.submit(0, [j])
        await self.others(decode=False)
        await wait_until(env, lambda: any(b.id == WC_STATUS and b.cycle > armed
                                          for b in env.monitor.w), "J's first status beat")
        first = next(b for b in env.monitor.w if b.id == WC_STATUS and b.cycle > armed)
        if first.strb:
            self.errs.append(f"the failing status beat went out with WSTRB 0x{first.strb:x}, "
                             f"0 expected")
        await env.drv.submit(0, [j2])
        await self.others()
        await self.end([PAR["WBUF_REC"]])

    async def wbuf_data(self):
        """Write burst buffer of the codeword data: a beat written into an empty buffer while
        the W engine waits for it goes to W from the bypass and is not checked (Architecture,
        "RAM parity"; data mover chapter, "RAM parity"), so which of J's beats are read from
        the RAM depends on W's timing. The test therefore arms COUNT 255 with the engine idle
        (every data-buffer write from then on, all J's: no other job runs until J has
        completed), and holds WREADY low from before J's data until 300 cycles after J's first
        data AW, so that the W FIFO is full and J's later beats are written into the RAM and
        read from it. J fails with status PARITY (RAM 1); PAR_ERR[1] counts J's injected beats
        read from the RAM (at least one), and at least one of J's data W beats goes out with
        WSTRB = 0 (a failing beat never reaches memory with strobes; which beats came from the
        RAM the ports do not show, so J's bytes are checked as before or the model's). After
        J's completion the injection is cancelled (COUNT 0) and the other jobs run."""
        env = self.env
        mon = env.monitor
        await self.setup()
        j = self.dec(0, 0x124, 3)
        j2 = self.dec(0, 0x125, 1)
        self.expect_parity(j, [PAR["WBUF_DATA"]])
        await self.par.arm(PAR["WBUF_DATA"], count=255)
        wch = env.mem.ram.write_if.w_channel
        wch.pause = True
        await env.drv.submit(0, [j])
        lo, hi = j.dst, j.dst + j.desc.count * j.prof.cw_bytes
        await wait_until(env, lambda: any(a.id == WC_DATA and lo <= a.addr % env.mem.size < hi
                                          for a in mon.aw), "J's first data AW")
        await ClockCycles(env.dut.core_clk, 300)
        wch.pause = False
        await env.drv.run_until_done([0])
        await self.par.cancel(PAR["WBUF_DATA"])
        if not any(b.id == WC_DATA and not b.strb and lo - env.mem.nb < b.lo % env.mem.size < hi
                   for b in mon.w):
            self.errs.append("no data W beat of J without strobes")
        await env.drv.submit(0, [j2])
        await self.others()
        await self.end([PAR["WBUF_DATA"]], counts={PAR["WBUF_DATA"]: (1, 255)})

    async def wbuf_cpl(self):
        """Write burst buffer of the completion entries: armed with the engine idle and a COUNT of
        one entry's beats (16 bytes over the bus width, rounded up: 1 in enterprise and wide, 4 in
        boot), so that every beat of the next entry written, J's (a one-job queue), fails (with
        COUNT 1 in boot only the first beat would lose its strobes and the rest of the entry land:
        the entry may be missing in part). Each beat goes out with WSTRB = 0 and is one report
        (PAR_ERR[3] = the beats), and the entry's write counts as failed, as one answered SLVERR
        (the queue manager chapter, "Completion entry write error"): CQ_TAIL advances past it, the
        ring slot stays as software left it, Q_STATUS.CQ_ERROR is set and Q_CTRL.ENABLE held clear,
        no job fails (J's data and records are the model's). Software skips the entry, clears
        CQ_ERROR and enables the queue again; J2 and the other queue's jobs complete normally."""
        env = self.env
        regs = env.regs
        drv = env.drv
        await self.setup()
        qm = drv.queues[0]
        j = self.dec(0, 0x130, 2)
        j2 = self.dec(0, 0x131, 1)
        beats = -(-PKGC["CPL_BYTES"] // env.mem.nb)
        _, armed = await self.par.arm(PAR["WBUF_CPL"], count=beats)
        await drv.submit(0, [j])
        status = q_reg(0, R["ERS_Q_STATUS"])
        ctrl = q_reg(0, R["ERS_Q_CTRL"])
        cq_error = R["ERS_QSTATUS_CQ_ERROR"]
        for _ in range(200):
            st = await regs.rd(status)
            if st & cq_error:
                break
            await ClockCycles(env.dut.core_clk, 100)
        else:
            raise AssertionError(f"Q_STATUS 0x{st:x}: no CQ error after the entry's parity "
                                 f"error")
        got = [b for b in env.monitor.w if b.id == WC_CPL and b.cycle > armed][:beats]
        if len(got) != beats or any(b.strb for b in got):
            self.errs.append(f"J's entry beats: {got} ({beats} beats with WSTRB 0 expected)")
        if await regs.rd(ctrl) & R["ERS_QCTRL_ENABLE"]:
            self.errs.append("Q_CTRL.ENABLE set in the CQ error state")
        tail = await regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"]))
        if tail != 1:
            self.errs.append(f"CQ_TAIL {tail}: the failed entry not counted as written")
        if await drv.poll(0):
            self.errs.append("the entry whose write failed landed in the ring")
        env.sb.check_job_memory(j)
        qm.pop()
        self.jobs.remove(j)
        await regs.wr(q_reg(0, R["ERS_Q_CQ_HEAD"]), qm.cq_head)
        await regs.wr(status, cq_error)
        await regs.wr(ctrl, R["ERS_QCTRL_ENABLE"])
        await drv.submit(0, [j2])
        await self.others()
        await self.end([PAR["WBUF_CPL"]], counts={PAR["WBUF_CPL"]: beats})

    async def wbuf_cpl_partial(self):
        """Write burst buffer of the completion entries, some beats of an entry failing: a
        completion entry is one burst of ceil(16 / bus bytes) beats (four at 32 bits, the
        phase bit 127 in the last); PAR_INJ inverts byte 0's parity of the RAM's next COUNT
        writes, and an entry's beats are written in order, so with the engine idle COUNT = c
        fails beats 0..c-1 of the next entry, the last of them holding entry bytes
        4(c-1)..4c-1 at 32 bits. One case for each c up to the entry's beats, each with queue
        0 holding a finished job's entry before J's: J's failing beats go out with WSTRB = 0
        (one report each), the entry's write counts as failed (the queue manager chapter,
        "Completion entry write error"): CQ_TAIL past it, Q_STATUS.CQ_ERROR, ENABLE held clear,
        PAR_ERR[3] = c, the capture, ERR_CAUSE.PARITY and .JOB, the error interrupt; no job
        fails (J's data and records exact). The ring slot is either J's whole entry or not
        owned by software (its phase bit not the current pass's: the memory formats chapter):
        never an entry of the current phase with bytes left unwritten; a slot not owned may
        hold any bytes (the entry "may be missing"). Software skips it, clears CQ_ERROR,
        enables the queue again and runs the next job, whose entry is the next case's finished
        one; the other queue's jobs run at the end. Where an entry is half a beat (256 bits),
        the cases are those of cpl_half_beat."""
        env = self.env
        drv = env.drv
        mon = env.monitor
        await self.setup()
        qm = drv.queues[0]
        beats = -(-PKGC["CPL_BYTES"] // env.mem.nb)
        phase_beat = (PKGC["CPL_BYTES"] - 1) // env.mem.nb
        await drv.submit(0, [self.dec(0, 0x138, 1)])
        await drv.run_until_done([0])
        half = PKGC["CPL_BYTES"] < env.mem.nb
        if half:
            await self.cpl_half_beat()
        else:
            for c in range(1, beats + 1):
                what = f"COUNT {c} (entry bytes 0..{c * env.mem.nb - 1} failing)"
                j = self.dec(0, 0x140 + 2 * c, 2)
                idx = qm.cq_head
                slot = qm.cq_entry_addr() % env.mem.size
                phase = qm.phase
                _, armed = await self.par.arm(PAR["WBUF_CPL"], count=c)
                await drv.submit(0, [j])
                await self.wait_cq_error(what)
                got = [b for b in mon.w if b.id == WC_CPL and b.cycle > armed][:beats]
                if len(got) != beats or any(b.strb for b in got[:c]):
                    self.errs.append(f"{what}: J's entry beats {got}: the first {c} with WSTRB 0 "
                                     f"expected")
                landed = [k for k, b in enumerate(got) if b.strb]
                raw = env.mem.read(slot, PKGC["CPL_BYTES"])
                env.logger.info(f"{what}: entry beats with strobes {landed} (phase in beat "
                                f"{phase_beat}); CQ slot {idx} holds {raw.hex()}")
                if raw[-1] >> 7 == phase:
                    bad, _ = completion_mismatch(j, Completion.unpack(raw))
                    if bad:
                        self.errs.append(f"{what}: CQ entry {idx} is owned by software (phase bit "
                                         f"{phase}) but is not J's whole entry: {raw.hex()} "
                                         f"({'; '.join(bad)})")
                else:
                    # Not owned by software: what the slot holds is not an entry.
                    env.sb.expected[slot:slot + len(raw)] = raw
                await self.skip_failed_entry(what, j, idx, c, 0x141 + 2 * c)
        await self.others()
        await self.test.finish()
        if half:
            self.check_cpl_strobes()
        check_completed(env, self.jobs)
        if self.errs:
            raise AssertionError(f"{len(self.errs)} mismatches: " + "; ".join(self.errs))

    async def wait_cq_error(self, what):
        """Poll Q_STATUS of queue 0 until CQ_ERROR is set (the failed entry write's response)."""
        env = self.env
        status = q_reg(0, R["ERS_Q_STATUS"])
        for _ in range(200):
            st = await env.regs.rd(status)
            if st & R["ERS_QSTATUS_CQ_ERROR"]:
                return
            await ClockCycles(env.dut.core_clk, 100)
        raise AssertionError(f"{what}: Q_STATUS 0x{st:x}: no CQ error after the entry's "
                             f"parity error")

    async def skip_failed_entry(self, what, j, idx, reports, next_tag):
        """After the failed write of J's entry at CQ index idx: Q_CTRL.ENABLE held clear,
        CQ_TAIL past the entry, J's data and records exact, the parity report (PAR_ERR[3] =
        reports, the capture, ERR_CAUSE.PARITY and .JOB, the error interrupt); then software
        skips the entry, clears CQ_ERROR, enables the queue again and runs a one-codeword job
        (tag next_tag) to completion."""
        env = self.env
        regs = env.regs
        drv = env.drv
        qm = drv.queues[0]
        ctrl = q_reg(0, R["ERS_Q_CTRL"])
        if await regs.rd(ctrl) & R["ERS_QCTRL_ENABLE"]:
            self.errs.append(f"{what}: Q_CTRL.ENABLE set in the CQ error state")
        tail = await regs.rd(q_reg(0, R["ERS_Q_CQ_TAIL"]))
        if tail != (idx + 1) % qm.cq_size:
            self.errs.append(f"{what}: CQ_TAIL {tail}: the failed entry {idx} not counted "
                             f"as written")
        env.sb.check_job_memory(j)
        self.errs += [f"{what}: {e}" for e in await check_parity_report(
            env, self.par, [PAR["WBUF_CPL"]], counts={PAR["WBUF_CPL"]: reports})]
        qm.pop()
        self.jobs.remove(j)
        await regs.wr(q_reg(0, R["ERS_Q_CQ_HEAD"]), qm.cq_head)
        await regs.wr(q_reg(0, R["ERS_Q_STATUS"]), R["ERS_QSTATUS_CQ_ERROR"])
        await regs.wr(ctrl, R["ERS_QCTRL_ENABLE"])
        await drv.submit(0, [self.dec(0, next_tag, 1)])
        await drv.run_until_done([0])

    async def cpl_half_beat(self):
        """The completion entry that is half a bus beat (256 bits: 16 bytes at a 16-byte
        aligned address, byte 0 or 16 of its beat). The entry is one burst of one beat; its
        WSTRB covers exactly the entry's 16 bytes (data mover chapter, "Writer": the strobes
        cover the bytes delivered), so the beat's other half is never written, whether it is
        the ring slot of another entry (the one before, landed) or of none yet (the one after).
        The burst buffer's check takes the word whole (data mover chapter, "RAM parity": the
        channel ORs its buffer's byte flags), so a failing byte in either half fails the beat:
        it leaves with WSTRB = 0, one report, the entry's write counts as failed (CQ error
        state, as in every case of wbuf_cpl_partial) and nothing of the entry lands: the bus
        word holding J's slot reads afterwards as before the arm (J's slot as software left it,
        so not owned by software; the other half unchanged). PAR_INJ with COUNT 1, armed with
        the engine idle, fails the next word written, J's entry; byte 0 of the word is byte 0
        of the beat. Cases (CPL_HALF_CASES), each with a finished entry before J's, one-codeword
        jobs first where needed to put J's slot at the case's offset: J's entry at byte 0 with
        byte 0 failing (the entry's half: its tag's low byte); at byte 16 with byte 0 failing
        (the other half: the finished entry before J's); at byte 16 and at byte 0 with ALL
        (both halves). After each case the next job's entry lands beside J's failed one (after
        the cases at byte 0, in the other half of J's beat) and is the model's. The memory
        compare at the end of the test finds any write into a failed entry's slot, and
        check_cpl_strobes checks every completion burst of the test."""
        env = self.env
        drv = env.drv
        mon = env.monitor
        qm = drv.queues[0]
        nb = env.mem.nb
        size = env.mem.size
        cb = PKGC["CPL_BYTES"]
        filler = 0x160
        self.cpl_failed = []
        for k, (off, all_bytes) in enumerate(CPL_HALF_CASES, 1):
            while qm.cq_entry_addr() % nb != off:
                await drv.submit(0, [self.dec(0, filler, 1)])
                filler += 1
                await drv.run_until_done([0])
            idx = qm.cq_head
            slot = qm.cq_entry_addr() % size
            word = slot - off
            halves = "both halves" if all_bytes else (
                "the entry's half" if off == 0 else "the other half")
            neighbour = (f"entry {(idx - 1) % qm.cq_size} (landed)" if off else
                         f"slot {(idx + 1) % qm.cq_size} (no entry yet)")
            what = (f"entry {idx} at byte {off} of its beat, {'ALL' if all_bytes else 'byte 0'} "
                    f"failing ({halves}; the other half {neighbour})")
            before = env.mem.read(word, nb)
            j = self.dec(0, 0x150 + 2 * k, 2)
            _, armed = await self.par.arm(PAR["WBUF_CPL"], count=1, all_bytes=all_bytes)
            await drv.submit(0, [j])
            await self.wait_cq_error(what)
            aws = [a for a in mon.aw if a.id == WC_CPL and a.cycle > armed]
            ws = [b for b in mon.w if b.id == WC_CPL and b.cycle > armed]
            if len(aws) != 1 or aws[0].addr % size // nb * nb != word or aws[0].len != 0:
                self.errs.append(f"{what}: J's entry bursts {aws}: one burst of one beat into "
                                 f"bus word 0x{word:x} expected")
            if len(ws) != 1 or ws[0].lo % size != word or ws[0].strb:
                self.errs.append(f"{what}: J's entry beats {ws}: one beat of bus word "
                                 f"0x{word:x} with WSTRB 0 expected")
            self.cpl_failed += [b.cycle for b in ws[:1]]
            after = env.mem.read(word, nb)
            raw = after[off:off + cb]
            env.logger.info(f"{what}: beat strobes {[hex(b.strb) for b in ws]}; CQ slot {idx} "
                            f"holds {raw.hex()}")
            if after != before:
                self.errs.append(f"{what}: bus word 0x{word:x} {before.hex()} before the arm, "
                                 f"{after.hex()} after the failed entry (unchanged expected)")
            if raw[-1] >> 7 == qm.phase:
                self.errs.append(f"{what}: CQ entry {idx} is owned by software (phase bit "
                                 f"{qm.phase}) after its failed write: {raw.hex()}")
            await self.skip_failed_entry(what, j, idx, 1, 0x151 + 2 * k)

    def check_cpl_strobes(self):
        """Half-beat entries: every completion burst of the test is one beat whose WSTRB is
        exactly its entry's 16 bytes (data mover chapter, "Writer": the strobes cover the bytes
        delivered), or 0 for the failed entries of cpl_half_beat, so that no completion beat
        writes a byte of the other half of its beat. No ring slot is written twice in the test
        and a queue's entries are written in ring order, so the n-th completion beat into a bus
        word carries the entry of the n-th ring slot of that word."""
        env = self.env
        mon = env.monitor
        nb = env.mem.nb
        size = env.mem.size
        cb = PKGC["CPL_BYTES"]
        slots = {}
        for qm in env.drv.queues.values():
            for i in range(qm.cq_size):
                a = (qm.cq_base + i * cb) % size
                slots.setdefault(a // nb * nb, []).append(a)
        seen = {}
        aws = [a for a in mon.aw if a.id == WC_CPL]
        ws = [b for b in mon.w if b.id == WC_CPL]
        if len(aws) != len(ws):
            self.errs.append(f"{len(aws)} completion bursts, {len(ws)} completion W beats")
        for a, b in zip(aws, ws):
            word = b.lo % size
            n = seen.get(word, 0)
            seen[word] = n + 1
            ring = sorted(slots.get(word, []))
            if a.len != 0 or n >= len(ring):
                self.errs.append(f"completion burst {a}, beat {b}: not one beat into a CQ slot "
                                 f"not yet written")
                continue
            want = 0 if b.cycle in self.cpl_failed else ((1 << cb) - 1) << (ring[n] - word)
            if b.strb != want:
                self.errs.append(f"completion burst {a}, beat {b}: WSTRB 0x{want:x} expected "
                                 f"(the entry at 0x{ring[n]:x})")

    async def decoder_ram(self, name):
        """Codeword buffer, errata store or Chien erasure flags: armed with the engine idle, so
        that the next write into the RAM is J's first codeword's (its first buffer row, its
        first errata row, its first erasure-flag entry). The codewords are correctable (1..t
        errors, or one erasure and fewer errors), so the buffer row and the errata row are
        read for release and the flag entry by the decision scan; no status record of J is
        written (the failing codeword's record is dropped with the job's). Encode jobs of the
        other queue, which never enter these RAMs, run beside J; the other decode jobs follow
        J's completion (the ports cannot show when the failing write happened)."""
        env = self.env
        await self.setup()
        j = self.dec_era(0, 0x140, 2) if name == "EFLAGS" else self.dec(0, 0x140, 2)
        j2 = self.dec(0, 0x141, 1)
        self.expect_parity(j, [PAR[name]])
        await self.par.arm(PAR[name])
        await env.drv.submit(0, [j])
        await self.others(decode=False)
        await env.drv.run_until_done([0])
        await env.drv.submit(0, [j2])
        await self.others()
        self.check_records_dropped(j, 0)
        await self.end([PAR[name]])

    async def prefetch(self, all_bytes):
        """Descriptor prefetch: armed with the engine idle, so that the next write into the
        prefetch RAM is J's entry (boot: each of its per-beat arrays and the state array
        inverts its next write, all J's). J completes with status PARITY and no data traffic;
        the queue goes on (J2). The tag is J's when the bytes holding it (and the failed-fetch
        flag's byte) passed (queue manager chapter, "RAM parity": one entry word, as in
        enterprise and wide, tag bytes 3 to 5 and flag byte 31; per-beat arrays, as at boot,
        tag bytes 0 and 1 of the beat-1 array, flag byte 0 of the state array): with ALL every
        byte fails, so tag 0; without ALL only byte 0 of each wrapper's word fails, so the tag
        is kept with one entry word and lost with per-beat arrays."""
        env = self.env
        await self.setup()
        j = self.dec(0, 0x150, 2)
        j2 = self.dec(0, 0x151, 1)
        keep = not all_bytes and prefetch_one_word(env.params)
        self.expect_parity(j, [PAR["PREFETCH"]], tag=None if keep else 0)
        _, armed = await self.par.arm(PAR["PREFETCH"], all_bytes=all_bytes)
        await env.drv.submit(0, [j])
        da = self.desc_addr(j)
        await wait_until(env, lambda: env.monitor.r_beat_with(da + 31, RS_DESC, armed),
                         "J's descriptor read")
        await ClockCycles(env.dut.core_clk, 40)
        await env.drv.submit(0, [j2])
        await self.others()
        await self.test.finish()
        self.check_no_traffic(j)
        await self.end([PAR["PREFETCH"]])

    async def trace(self):
        """Trace RAM: the trace is cleared and enabled (stop when full, so that no later
        write overwrites the entry), then armed, so that the next entry written (index
        TRC_STATUS.PTR at the arm) fails. Jobs on both queues run and complete normally (no
        job is affected). One window read of that entry's word 1 shows PERR (bit 15) and makes
        the one report (PAR_ERR[8] = 1, PAR_CAPTURE RAM 8 with the entry's index as address);
        the other entries read back with PERR clear; ERR_CAUSE.PARITY without JOB."""
        env = self.env
        await self.setup()
        dbg = MonitorAccess(env)
        await dbg.trace_ctrl(enable=True, stop_full=True)
        await dbg.trace_clear()
        idx = (await dbg.trace_status())["ptr"]
        await self.par.arm(PAR["TRACE"])
        await env.drv.submit(0, [self.dec(0, 0x160, 1), self.enc(0, 0x161, 1)])
        await self.others()
        await self.test.finish()
        st = await dbg.trace_status()
        n = env.params["TRACE_DEPTH"] if st["wrapped"] else st["ptr"]
        if n <= idx:
            raise AssertionError(f"no trace entry written at index {idx} (status {st})")
        w1 = await env.regs.rd(trace_addr(idx, 1))
        perr = 1 << M["TRC_PERR_BIT"]
        if not w1 & perr:
            self.errs.append(f"trace entry {idx} word 1 0x{w1:08x}: PERR clear after its "
                             f"injected write")
        got = await self.par.snap_counters()
        if got[PAR["TRACE"]] != 1:
            self.errs.append(f"PAR_ERR[8] = {got[PAR['TRACE']]} after one window read of the "
                             f"failing entry, 1 expected")
        for i in range(min(n, 8)):
            if i == idx:
                continue
            v = await env.regs.rd(trace_addr(i, 1))
            if v & perr:
                self.errs.append(f"trace entry {i} word 1 0x{v:08x}: PERR set")
        await self.end([PAR["TRACE"]], counts={}, job_error=False, addr=idx)

    async def two_rams(self):
        """Errors in two RAMs of one job: the codeword buffer and the errata store, both armed
        with the engine idle, so that row 0 of J's first codeword fails in both. The release
        reads row b of the slot and of the errata area in one cycle (codeword buffer chapter,
        Release), so both words are used together: both counters count one, the capture holds
        the lower RAM number (codeword buffer) and J's status names either RAM."""
        env = self.env
        await self.setup()
        j = self.dec(0, 0x170, 2)
        j2 = self.dec(0, 0x171, 1)
        self.expect_parity(j, [PAR["CBUF"], PAR["ERRATA"]])
        await self.par.arm(PAR["CBUF"])
        await self.par.arm(PAR["ERRATA"])
        await env.drv.submit(0, [j])
        await self.others(decode=False)
        await env.drv.run_until_done([0])
        await env.drv.submit(0, [j2])
        await self.others()
        self.check_records_dropped(j, 0)
        await self.end([PAR["CBUF"], PAR["ERRATA"]], capture_rams=[PAR["CBUF"]])

    async def abort(self):
        """An error during an abort of the same queue, in two rounds on queue 0: J (6
        codewords) with J2 and J3 behind it; the memory holds back J's first beat of codeword
        2, PAR_INJ is armed for the reorder buffer, and Q_CTRL.ABORT is written: in the first
        round the beat is released at the write's issue (it is delivered a few cycles later,
        while the write crosses into the core clock domain: the parity report tends to come
        first), in the second once the write has been answered (the abort first). Each time J
        completes once, as ABORTED or PARITY (the first error wins; which came first the ports
        do not show exactly); J2 and J3 as aborted (or OK if finished). The beat is used only
        if delivered for the job: PAR_ERR[0] is 0 or 1, and 1 when J reports PARITY; the
        capture and ERR_CAUSE.PARITY follow the counter, and are cleared after each round.
        The pending injection is cancelled (COUNT 0) after the abort is done, so nothing later
        fails; the queue is enabled again, and runs a new job after the second round."""
        env = self.env
        await self.setup()
        for rnd, beat_first in enumerate((True, False)):
            tag = 0x180 + 8 * rnd
            j = self.dec(0, tag, 6)
            self.dec(0, tag + 1, 1)
            self.enc(0, tag + 2, 1)
            nb = env.mem.nb
            word = -(-(j.src + 2 * j.prof.cw_bytes) // nb) * nb
            gate = ReadGate(env)
            gate.hold(RS_COPY[0], word)
            await env.drv.submit(0, self.jobs[-3:])
            await gate.wait_held()
            mark_abort_window(env, 0)
            j.outcomes = [parity_outcome(PAR["ROB"]), Outcome(CPL_ABORTED)]
            await self.par.arm(PAR["ROB"])
            write = cocotb.start_soon(env.regs.wr(q_reg(0, R["ERS_Q_CTRL"]),
                                                  R["ERS_QCTRL_ABORT"]))
            if beat_first:
                gate.release()
            await write
            gate.release()
            await abort_queue(env, 0, write=False)
            await self.par.cancel(PAR["ROB"])
            for x in env.drv.queues[0].pending:
                x.outcomes = None
            await reenable_queue(env, 0)
            await self.abort_round_checks(j, "beat released first" if beat_first else
                                          "abort answered first")
        await env.drv.submit(0, [self.dec(0, 0x190, 1)])
        await self.others()
        await self.test.finish()
        check_completed(env, self.jobs)
        self.errs += [f"after the rounds: {e}" for e in
                      await self.parity_quiet()]
        if self.errs:
            raise AssertionError(f"{len(self.errs)} mismatches: " + "; ".join(self.errs))

    async def parity_quiet(self):
        """No parity report since the last snapshot, nothing captured, no parity cause."""
        errs = []
        got = await self.par.snap_counters()
        cap = await self.par.capture()
        cause = await self.env.regs.rd(R["ERS_R_ERR_CAUSE"])
        if any(got) or cap["valid"] or cause & R["ERS_ERR_PARITY"]:
            errs.append(f"PAR_ERR {got}, PAR_CAPTURE 0x{cap['raw']:08x}, ERR_CAUSE 0x{cause:x}")
        return errs

    async def abort_round_checks(self, j, what):
        env = self.env
        got = await self.par.snap_counters()
        st = j.cpl.status
        n0 = got[PAR["ROB"]]
        errs = []
        if any(got[r] for r in range(len(got)) if r != PAR["ROB"]):
            errs.append(f"PAR_ERR {got}: a report of another RAM")
        if n0 > 1 or (st == CPL_PARITY and n0 != 1):
            errs.append(f"J status {st}, PAR_ERR[0] = {n0}")
        if st == CPL_PARITY and parity_ram(j.cpl) != PAR["ROB"]:
            errs.append(f"J's PARITY completion names RAM {parity_ram(j.cpl)}")
        cap = await self.par.capture()
        cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
        parity_cause = bool(cause & R["ERS_ERR_PARITY"])
        if bool(cap["valid"]) != bool(n0) or parity_cause != bool(n0):
            errs.append(f"PAR_ERR[0] = {n0}, PAR_CAPTURE 0x{cap['raw']:08x}, ERR_CAUSE "
                        f"0x{cause:x}: capture and cause follow the report")
        env.logger.info(f"PARITY abort ({what}): J status {st}, PAR_ERR[0] {n0}")
        if n0:
            # The counters were read by the snapshot above: the capture, the cause, clearing.
            errs += await check_parity_report(env, self.par, [PAR["ROB"]], counts={})
        else:
            await env.regs.wr(R["ERS_R_ERR_CAUSE"], cause)
            await env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_ERROR"])
        self.errs += [f"round '{what}': {e}" for e in errs]
