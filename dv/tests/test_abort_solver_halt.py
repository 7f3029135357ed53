"""The requirements' corner case "queue abort while a codeword sits in a solver", reached and
proven in both configurations from the ports and the specification's registers, with the
specification's exact latencies of an isolated codeword instead of bounds; and a queue abort
while halt-on-failure holds the aborted job's codeword.

Halt phase. HALT_CTRL armed in its "any codeword" mode, a six-codeword job of queue 0 and one
behind it: the first decision halts (HALT_CTX: codeword 0 of that job). A job of the other
queue is submitted behind it. Over two snapshot periods while halted HALT_CYCLES and
STALL_CBUF equal CYCLES and no data beat is written; the stall counters are logged (in
top_boot_errors and top_enterprise_errors STALL_KES read 0 and STALL_CSEE equalled CYCLES:
behind the held codeword the buffer's slots hold at most N_SLOTS codewords whose release has
not started and the Chien search takes all of them, so a halt does not back the pipeline up
into the solver bank, and the solver part below does not use it). Q_CTRL.ABORT is written
while halted: the halt stays in effect, ABORT_DONE stays clear (the held codeword's job is in
flight). The specification gives the held codeword's release on HALT_RESUME and the abort's
rule for codewords already past the packer (released without a data write); read together,
the test accepts only this: after the resume the held codeword leaves and is not written, both
accepted jobs of queue 0 complete as aborted, none of their data bytes is written and a status
record only for a codeword decided before the abort; ABORT_DONE, re-enable, a new job and the
other queue's job complete OK.

Aimed attempts. Each starts with the engine idle (STATUS.IDLE, both queues' Q_STATUS.ACTIVE
clear), so the first codeword of queue 0's job J has nothing ahead of it in the pipeline: the
trace, cleared while idle, must show its decision (CW_DECISION, queue 0, J's tag, index 0)
before every other one. It has no erasures (no bitmap) and 2v < n-k errors (the decision's
n_err and n_era are checked against the model), so by the specification's latencies, with
nothing ahead (free solver, output register, scan set, errata store, release and FIFOs):
  * solver bank: input handshake in cycle L, array loaded at the end of L, iterations in
    L+1..L+N-1 (N = n-k), output register valid from L+N (solver chapter, e = 0, no tie);
  * Chien search: takes it in L+N (scan set free), its decision scan runs ceil(B/2) pair
    rows, B the codeword's beats, and the decision is valid C = ceil(B/2)+2 cycles after the
    handshake (the decision scan of the specification's latency budget: solver result in 23,
    pair rows 24..31, decision by 33 for B = 16; Chien search chapter);
  * codeword buffer: it takes a decision in the cycle it is valid, whatever its errata rows
    (codeword buffer chapter);
  * the trace timestamp is the cycle after the handshake (monitor chapter).
So with D the decision's timestamp the codeword is in its solver in cycles D-C-N .. D-C-2.
Software writes Q_CTRL.ABORT aimed at the middle of that window, timed from the AR of J's
first codeword (the register clock at the core clock's rate, so that the write's latency is
the same in every attempt; the first attempt is late on purpose and measures where the window
is). The ABORT trace entry's timestamp T, checked against the write's issue and answer, is
the cycle after the abort started; the slots are marked in the cycle after the write. An
attempt reaches the corner when the solver held the codeword in every cycle T-2 .. T+1, i.e.
D-C-N+2 <= T <= D-C-3; J and the job behind it (J2, if accepted) must then complete as
aborted, and J's first decision, taken after its slot failed, is traced as discarded (reason
DISCARDED, no counts: the specification's rule for codewords of a failed job). A decision
traced as not discarded must carry the model's counts and come no earlier than the abort
allows.

Checks of every attempt: one ABORT entry; queue 0's accepted jobs complete once each and in
ring order, as aborted or OK if finished; a job of the other queue, submitted after J's first
read, completes OK with correct data and records; ABORT_DONE with ACTIVE clear, its W1C, and a
re-enable with a new job of queue 0 that completes correctly. A codeword of queue 0 decided
after the abort (or never, discarded) has no data or status record byte written (no W beat
with a strobe on it, memory as before the job). Nothing hangs: ABORT_DONE within a bound, the
cycle watchdog over the whole test."""

import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.err_tools import RS_COPY, WC_DATA, abort_queue, mark_abort_window, reenable_queue
from env.regmap import M, R, q_reg
from env.stimulus import decode_job
from model.dbg_model import TEV
from model.top_model import CPL_ABORTED, CPL_OK, UNC_DISCARDED

ATTEMPTS = 8
J_CODEWORDS = 4
J2_CODEWORDS = 2
K_CODEWORDS = 2
WATCH_CYCLES = 8000
A40 = (1 << 40) - 1
HALT_COUNTERS = ["CYCLES", "CW_DECODED", "STALL_PACK", "STALL_SYN", "STALL_ERA", "STALL_KES",
                 "STALL_CSEE", "STALL_CBUF", "STALL_WRITE", "HALT_CYCLES"]


def strobed_bytes(mon, lo, hi):
    """(cycle, byte address) of every W byte written (strobe set) in [lo, hi)."""
    out = []
    for b in mon.w:
        blo = b.lo & A40
        if not b.strb or blo >= hi or blo + mon.nb <= lo:
            continue
        for i in range(mon.nb):
            if b.strb >> i & 1 and lo <= blo + i < hi:
                out.append((b.cycle, blo + i))
    return out


def cw_areas(job, c):
    """Byte ranges [lo, hi) of codeword c's data and status record."""
    cwb = job.prof.cw_bytes
    rec = job.dst + (job.rec_addr - job.desc.dst) + 8 * c
    return [(job.dst + c * cwb, job.dst + (c + 1) * cwb), (rec, rec + 8)]


@pyuvm.test()
class AbortSolverHaltTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        await fast_registers(env)
        nq = env.params["N_QUEUES"]
        p = env.params["P"]
        self.q1 = q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        prof = env.profiles[0]
        self.nk = nk = prof.nk
        self.beats = (prof.n + (-prof.n) % p) // p
        # 2v < n-k: no tie at the locator's top, so the solver's latency is exactly n-k.
        self.v_max = (nk - 1) // 2
        self.dbg = MonitorAccess(env)
        self.tag = 0x0A00
        await self.dbg.trace_ctrl(enable=True, types=(TEV["ABORT"], TEV["CW_DECISION"]))
        await self.halt_phase()
        # Abort write issue, in cycles after the AR of J's first codeword: late on purpose in
        # the first attempt (the codeword decided, its window measured), then aimed.
        offset = 2 * (self.beats + nk) + 40
        hit = None
        log = []
        for attempt in range(ATTEMPTS):
            verdict, shift, line = await self.attempt(attempt, offset)
            log.append(line)
            env.logger.info(line)
            if verdict:
                hit = (attempt, line)
                break
            offset = max(0, offset + shift)
        await self.finish()
        await normal_clocks(env)
        if hit is None:
            raise AssertionError(f"in {ATTEMPTS} attempts no abort came while the solver held "
                                 f"queue 0's codeword: corner case not reached: "
                                 + " | ".join(log))
        env.logger.info(f"corner reached in attempt {hit[0]}: {hit[1]}")

    def jobs(self, counts):
        """Decode jobs of the shipped profile 0, (queue, codewords) each, 2v < n-k errors."""
        out = []
        for q, n in counts:
            out.append(decode_job(self.env, q, self.tag, 0,
                                  [self.env.rng.randint(0, self.v_max) for _ in range(n)]))
            self.tag += 1
        return out

    async def abort_done(self, when, jobs):
        """ABORT_DONE awaited (consuming the CQ), ACTIVE clear; the jobs not accepted at the
        abort stay in the ring and run normally after the re-enable. Returns (accepted jobs,
        SQ head)."""
        env = self.env
        qm = env.drv.queues[0]
        head = await abort_queue(env, 0, write=False)
        st = await env.regs.rd(q_reg(0, R["ERS_Q_STATUS"]))
        if st & R["ERS_QSTATUS_ACTIVE"]:
            raise AssertionError(f"{when}: Q_STATUS 0x{st:x} with ABORT_DONE and ACTIVE")
        for job in qm.pending:
            job.outcomes = None
            job.abort_window = False
        return [job for job in jobs if all(job is not x for x in qm.pending)], head

    async def after_abort(self, when, others):
        """Re-enable queue 0 with a new job; it and the other queue's jobs complete OK."""
        env = self.env
        await reenable_queue(env, 0)
        new = self.jobs([(0, 2)])
        await env.drv.submit(0, new)
        await env.drv.run_until_done()
        for job in others + new:
            if job.cpl.status != CPL_OK:
                raise AssertionError(f"{when}: job 0x{job.tag:04x} of queue {job.queue} status "
                                     f"{job.cpl.status}, expected OK")

    async def halt_phase(self):
        """Halt ANY on queue 0's first codeword, the pipeline backed up behind it, an abort of
        queue 0 while halted, resume. The specification gives the halted codeword's release
        (HALT_RESUME) and the abort's rule for codewords past the packer (released without a
        data write); read together: on resume the held codeword of the aborted job leaves the
        gate and is not written, and the job completes as aborted after the resume."""
        env = self.env
        dbg = self.dbg
        mon = env.monitor
        regs = env.regs
        when = "halt phase"
        await self.check_idle_engine(when, (0, self.q1))
        await dbg.trace_clear()
        j0, j1 = self.jobs([(0, 6), (0, 2)])
        await dbg.halt_arm(any_cw=True)
        await env.drv.submit(0, [j0, j1])
        waited = 0
        while not (await dbg.halt_status())["halted"]:
            await env.clk.core_cycles(50)
            waited += 50
            if waited > WATCH_CYCLES:
                raise AssertionError(f"{when}: no halt in {WATCH_CYCLES} cycles")
        halted_at = mon.cycle
        ctx = await dbg.rd(M["R_HALT_CTX"])
        htag = await dbg.rd(M["R_HALT_TAG"]) & 0xFFFF
        if (ctx & 0xFFFF, ctx >> 24 & 7, htag) != (0, 0, j0.tag):
            raise AssertionError(f"{when}: HALT_CTX 0x{ctx:x} tag 0x{htag:x}, expected codeword "
                                 f"0 of queue 0's job 0x{j0.tag:04x}")
        # The other queue's job, behind the halted codeword.
        k = self.jobs([(self.q1, 2)])
        await env.drv.submit(self.q1, k)
        await env.clk.core_cycles(300)
        await dbg.snap()
        await env.clk.core_cycles(200)
        await dbg.snap()
        before = await dbg.read_counters(HALT_COUNTERS)
        mark_abort_window(env, 0)
        await regs.wr(q_reg(0, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ABORT"])
        await env.clk.core_cycles(300)
        st = await regs.rd(q_reg(0, R["ERS_Q_STATUS"]))
        await dbg.snap()
        after = await dbg.read_counters(HALT_COUNTERS)
        hs = await dbg.halt_status()
        env.logger.info(f"{when}: counters of a halted period before the abort {before}, of "
                        f"the period with the abort {after}")
        errs = []
        if not hs["halted"]:
            errs.append(f"HALT_STATUS {hs} after the abort: the halt ended without HALT_RESUME")
        if st & R["ERS_QSTATUS_ABORT_DONE"]:
            errs.append(f"Q_STATUS 0x{st:x}: ABORT_DONE while the aborted job's codeword is "
                        f"held")
        for name, c in (("before the abort", before), ("with the abort", after)):
            for cnt in ("HALT_CYCLES", "STALL_CBUF"):
                if c[cnt] != c["CYCLES"]:
                    errs.append(f"{name}: {cnt} {c[cnt]} in a halted period of {c['CYCLES']} "
                                f"cycles")
        held = [w for w in mon.w if w.id == WC_DATA and w.strb and w.cycle >= halted_at]
        if held:
            errs.append(f"{len(held)} data beats written while halted (first in cycle "
                        f"{held[0].cycle})")
        if errs:
            raise AssertionError(f"{when}: " + "; ".join(errs))
        await dbg.halt_resume()
        accepted, head = await self.abort_done(when, [j0, j1])
        await regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_HALT"])
        trace = await dbg.read_trace()
        tau = self.abort_ts(when, trace)
        if all(j0 is not a for a in accepted):
            raise AssertionError(f"{when}: the halted job not accepted")
        bad = [a for a in accepted if a.cpl.status != CPL_ABORTED]
        if bad:
            raise AssertionError(f"{when}: jobs {[hex(a.tag) for a in bad]} of queue 0 "
                                 f"completed with {[a.cpl.status for a in bad]}, aborted "
                                 f"expected (the first one's codeword held at the abort)")
        # Nothing of queue 0 was released before the abort: no data byte written; status
        # records only of codewords decided before it.
        self.check_unwritten(when, trace, tau, accepted, data_ok_before=False)
        await self.after_abort(when, k)
        env.logger.info(f"{when}: ABORT timestamp {tau}, SQ head {head}, queue 0's jobs "
                        f"{[(hex(a.tag), a.cpl.status) for a in accepted]}")

    async def attempt(self, attempt, offset):
        env = self.env
        drv = env.drv
        mon = env.monitor
        regs = env.regs
        when = f"attempt {attempt}"
        await self.check_idle_engine(when, (0, self.q1))
        await self.dbg.trace_clear()
        j, j2, k = self.jobs([(0, J_CODEWORDS), (0, J2_CODEWORDS), (self.q1, K_CODEWORDS)])
        ar_seen = len(mon.ar)
        nb = mon.nb
        await drv.submit(0, [j, j2])
        first_ar = None
        for _ in range(WATCH_CYCLES):
            await RisingEdge(env.dut.core_clk)
            for bu in mon.ar[ar_seen:]:
                a = (bu.addr & A40) // nb * nb
                if bu.id == RS_COPY[0] and a <= j.src < a + (bu.len + 1) * nb:
                    first_ar = bu.cycle
                    break
            ar_seen = len(mon.ar)
            if first_ar is not None:
                break
        else:
            raise AssertionError(f"{when}: J's first codeword not read in {WATCH_CYCLES} "
                                 f"cycles")
        # The other queue's job: dispatched behind J, so its codewords follow J's.
        await drv.submit(self.q1, [k])
        while mon.cycle < first_ar + offset:
            await RisingEdge(env.dut.core_clk)
        mark_abort_window(env, 0)
        t_issue = mon.cycle
        await regs.wr(q_reg(0, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ABORT"])
        t_resp = mon.cycle
        accepted, head = await self.abort_done(when, [j, j2])
        await self.after_abort(when, [k])
        trace = await self.dbg.read_trace()
        # The ABORT entry's timestamp against the write: AXI-monitor cycle = timestamp + an
        # offset in [off_lo, off_hi]; the write took effect between its issue and answer, the
        # entry's timestamp is the cycle after (the tap), the slots are marked then.
        off_lo, off_hi = await self.dbg.ts_offset()
        tau = self.abort_ts(when, trace)
        if not t_issue - off_hi + 1 <= tau <= t_resp - off_lo + 2:
            raise AssertionError(f"{when}: ABORT timestamp {tau} outside the write's cycles "
                                 f"{t_issue}..{t_resp} (timestamp offset {off_lo}..{off_hi})")
        return self.judge(when, trace, j, accepted, head, (t_issue, t_resp, first_ar, offset))

    async def check_idle_engine(self, when, queues):
        """Nothing in flight: STATUS.IDLE and no queue active (so no codeword in the
        pipeline ahead of the attempt's first one)."""
        regs = self.env.regs
        st = await regs.rd(R["ERS_R_STATUS"])
        act = [await regs.rd(q_reg(q, R["ERS_Q_STATUS"])) & R["ERS_QSTATUS_ACTIVE"]
               for q in queues]
        if not st & R["ERS_STATUS_IDLE"] or any(act):
            raise AssertionError(f"{when}: engine not idle at the start (STATUS 0x{st:x}, "
                                 f"ACTIVE {act})")

    def abort_ts(self, when, trace):
        aborts = [e for e in trace if e.type == TEV["ABORT"] and e.queue == 0]
        if len(aborts) != 1:
            raise AssertionError(f"{when}: {len(aborts)} ABORT trace entries of queue 0, one "
                                 f"expected: {[e.describe() for e in trace]}")
        return aborts[0].ts

    def check_unwritten(self, when, trace, tau, accepted, data_ok_before):
        """Queue 0's accepted jobs end in the abort (ABORTED, or OK if finished); a codeword
        decided after the abort, or never (discarded), has no data or record byte written (no
        W beat with a strobe on it, memory as before the job). A codeword decided before it
        may have its record written, and its data too when data_ok_before."""
        env = self.env
        mon = env.monitor
        dec_of = {(e.queue, e.tag, e.w2 & 0xFFFF): e for e in trace
                  if e.type == TEV["CW_DECISION"]}
        errs = []
        for job in accepted:
            cpl = getattr(job, "cpl", None)
            if cpl is None:
                errs.append(f"job 0x{job.tag:04x}: no completion")
                continue
            if cpl.status not in (CPL_ABORTED, CPL_OK):
                errs.append(f"job 0x{job.tag:04x}: status {cpl.status}")
            for c in range(job.desc.count):
                e = dec_of.get((0, job.tag, c))
                before = e is not None and e.ts <= tau + 2
                if cpl.status == CPL_OK and not before:
                    errs.append(f"job 0x{job.tag:04x} completed OK with codeword {c} "
                                f"decided after the abort (or discarded)")
                areas = cw_areas(job, c)
                if before:
                    areas = [] if data_ok_before else areas[:1]
                for lo, hi in areas:
                    wr = strobed_bytes(mon, lo, hi)
                    if wr:
                        errs.append(f"job 0x{job.tag:04x} codeword {c} (decided "
                                    f"{'at ' + str(e.ts) if e else 'never'}, abort at "
                                    f"{tau}): {len(wr)} bytes written in [0x{lo:x}, "
                                    f"0x{hi:x}), first 0x{wr[0][1]:x} in cycle {wr[0][0]}")
                    old = self.before_bytes(job, lo, hi)
                    got = env.mem.read(lo % env.mem.size, hi - lo)
                    if old is not None and got != old:
                        errs.append(f"job 0x{job.tag:04x} codeword {c}: memory at 0x{lo:x} "
                                    f"changed")
        if errs:
            raise AssertionError(f"{when} (abort at timestamp {tau}): " + "; ".join(errs))
        return dec_of

    def judge(self, when, trace, j, accepted, head, times):
        """(corner reached, shift of the next attempt's write, summary line); raises on a
        wrong outcome or a byte written where none may be."""
        nk, beats = self.nk, self.beats
        t_issue, t_resp, first_ar, offset = times
        tau = self.abort_ts(when, trace)
        if all(j is not a for a in accepted):
            raise AssertionError(f"{when}: J, read before the abort, not accepted")
        dec_of = self.check_unwritten(when, trace, tau, accepted, data_ok_before=True)
        target = dec_of.get((0, j.tag, 0))
        if target is None:
            # J's first codeword was cut by the abort before the solver: too early.
            shift = beats + nk
            return False, shift, (f"{when}: abort at {tau} (offset {offset}), J's first "
                                  f"codeword not decided: next write {shift} later")
        earlier = [e for e in dec_of.values() if e.ts < target.ts]
        if earlier:
            raise AssertionError(f"{when}: decisions before the first codeword's from an idle "
                                 f"engine: {[e.describe() for e in earlier]}")
        rec = j.records[0]
        n_err, n_era = target.w2 >> 16 & 0xFF, target.w2 >> 24 & 0xFF
        d = target.ts
        # A decision taken after its slot failed is discarded: the abort came first (the slot
        # is marked by the cycle of the ABORT timestamp, the decision's timestamp is the cycle
        # after its handshake). Otherwise the decision is the model's and the abort did not
        # come well before it.
        discarded = target.w3 == ((UNC_DISCARDED << 1) | 1) and (target.w2 >> 16) == 0
        if discarded:
            if tau > d:
                raise AssertionError(f"{when}: J's first decision {target.describe()} traced "
                                     f"as discarded before the abort at {tau}")
        elif (target.w3 & 1 or (n_err, n_era) != (rec.n_errors, 0) or 2 * n_err >= nk
              or tau < d - 2):
            raise AssertionError(f"{when}: J's first decision {target.describe()}, model "
                                 f"record {rec}, abort at {tau}")
        chien = (beats + 1) // 2 + 2  # Chien search: input handshake to decision valid
        taken = d - 1 - chien  # the Chien search's input handshake, the solver's output
        lo, hi = taken - nk + 3, taken - 2
        solver = (taken - nk + 1, taken - 1)
        line = (f"{when}: ABORT timestamp {tau}, J's first codeword decided at {d}, in its "
                f"solver {solver[0]}..{solver[1]}, abort window [{lo}, {hi}] (write issued "
                f"{t_issue - first_ar} cycles after its AR, answered {t_resp - t_issue} cycles "
                f"later); queue 0's accepted jobs "
                f"{[(f'0x{a.tag:04x}', a.cpl.status) for a in accepted]}, SQ head {head}")
        if lo <= tau <= hi:
            if not discarded:
                raise AssertionError(f"{line}: J's first codeword was in the solver at the "
                                     f"abort, so its decision must be traced as discarded")
            bad = [a for a in accepted if a.cpl.status != CPL_ABORTED]
            if bad:
                raise AssertionError(f"{line}: J's first codeword was in the solver at the "
                                     f"abort, so every accepted job of queue 0 must complete "
                                     f"as aborted")
            return True, 0, line
        return False, (lo + hi) // 2 - tau, line

    def before_bytes(self, job, lo, hi):
        """The memory bytes [lo, hi) as they were before the job (None: not an output area)."""
        for a, old, _new in getattr(job, "before", []):
            o = lo % self.env.mem.size
            if a <= o and o + (hi - lo) <= a + len(old):
                return old[o - a:o - a + (hi - lo)]
        return None
