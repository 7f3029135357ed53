"""The requirements' corner case "queue abort while a codeword sits in a solver", reached and
proven in both configurations from the ports and the specification's registers, with the
specification's exact latencies of an isolated codeword instead of bounds.

Why not the halt. Halt-on-failure in its "any codeword" mode holds the first decided codeword
at the codeword buffer's output; behind it the buffer's slots hold at most N_SLOTS codewords
whose release has not started (plus one beat ahead in the syndrome computer), and the Chien
search takes all of them (its shadow set, errata and decision FIFOs), so the solver bank stays
empty. Measured in top_boot_errors with five profiles from one beat to 64 beats a codeword:
during a halt STALL_KES stays 0 while STALL_CSEE, STALL_CBUF and HALT_CYCLES equal CYCLES.

Method. Each attempt starts with the engine idle (STATUS.IDLE, both queues' Q_STATUS.ACTIVE
clear), so the first codeword of queue 0's job J has nothing ahead of it in the pipeline: the
trace, cleared while idle, must show its decision (CW_DECISION, queue 0, J's tag, index 0)
before every other one. It has no erasures (no bitmap) and 2v < n-k errors (the decision's
n_err and n_era are checked against the model), so by the specification's latencies, with
nothing ahead (free solver, output register, scan set, errata store, release and FIFOs):
  * solver bank: input handshake in cycle L, array loaded at the end of L, iterations in
    L+1..L+N-1 (N = n-k), output register valid from L+N (solver chapter, e = 0, no hazard);
  * Chien search: takes it in L+N (scan set free), decision valid B+4 cycles later, B the
    codeword's beats, its rows taken at once (Chien search chapter);
  * codeword buffer: release starts in the cycle its last errata row is taken, the decision
    is taken in the cycle it is valid (codeword buffer chapter);
  * the trace timestamp is the cycle after the handshake (monitor chapter).
So with D the decision's timestamp the codeword is in its solver in cycles D-B-N-4 .. D-B-6.
Software writes Q_CTRL.ABORT aimed at the middle of that window, timed from the AR of J's
first codeword (the register clock at the core clock's rate, so that the write's latency is
the same in every attempt; the first attempt is late on purpose and measures where the window
is). The ABORT trace entry's timestamp T is the cycle after the abort started; the slots are
marked in the cycle after the write. An attempt reaches the corner when the solver held the
codeword in every cycle T-2 .. T+1, i.e. D-B-N-2 <= T <= D-B-7.

Checks, every attempt: one ABORT entry; queue 0's accepted jobs (J, then J2 behind it, both
multi-codeword) complete once each and in ring order, as aborted or OK if finished; a job of
the other queue, submitted after J's first read, completes OK with correct data and records;
ABORT_DONE, its W1C, and re-enable with a new job of queue 0 that completes correctly. A
codeword of queue 0 decided after the abort (or never, discarded) has no data or status
record byte written (no W beat with a strobe on it, memory as before the job). When the
corner is reached: J completes as aborted and none of J's or J2's output bytes is written.
Nothing hangs: ABORT_DONE within a bound, the cycle watchdog over the whole test."""

import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.err_tools import RS_COPY, abort_queue, mark_abort_window, reenable_queue
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.dbg_model import TEV
from model.top_model import CPL_ABORTED, CPL_OK

ATTEMPTS = 8
J_CODEWORDS = 4
J2_CODEWORDS = 2
K_CODEWORDS = 2
WATCH_CYCLES = 8000
A40 = (1 << 40) - 1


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
        drv = env.drv
        rng = env.rng
        mon = env.monitor
        regs = env.regs
        await fast_registers(env)
        nq = env.params["N_QUEUES"]
        p = env.params["P"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        prof = env.profiles[0]
        nk = prof.nk
        beats = (prof.n + (-prof.n) % p) // p
        # 2v < n-k: no tie at the locator's top, so the solver's latency is exactly n-k.
        v_max = (nk - 1) // 2
        dbg = MonitorAccess(env)
        await dbg.trace_ctrl(enable=True, types=(TEV["ABORT"], TEV["CW_DECISION"]))
        ctrl = q_reg(0, R["ERS_Q_CTRL"])
        # Abort write issue, in cycles after the AR of J's first codeword: late on purpose in
        # the first attempt (the codeword decided, its window measured), then aimed.
        offset = 2 * (beats + nk) + 40
        tag = 0x0A00
        hit = None
        log = []
        for attempt in range(ATTEMPTS):
            await self.check_idle_engine(attempt, (0, q1))
            await dbg.trace_clear()
            j = decode_job(env, 0, tag, 0, [rng.randint(0, v_max)]
                           + [rng.randint(0, v_max) for _ in range(J_CODEWORDS - 1)])
            j2 = decode_job(env, 0, tag + 1, 0, [rng.randint(0, v_max)
                                                 for _ in range(J2_CODEWORDS)])
            k = decode_job(env, q1, tag + 2, 0, [rng.randint(0, v_max)
                                                  for _ in range(K_CODEWORDS)])
            tag += 4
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
                raise AssertionError(f"attempt {attempt}: J's first codeword not read in "
                                     f"{WATCH_CYCLES} cycles")
            # The other queue's job: dispatched behind J, so its codewords follow J's.
            await drv.submit(q1, [k])
            while mon.cycle < first_ar + offset:
                await RisingEdge(env.dut.core_clk)
            mark_abort_window(env, 0)
            t_issue = mon.cycle
            await regs.wr(ctrl, R["ERS_QCTRL_ABORT"])
            t_resp = mon.cycle
            head = await abort_queue(env, 0, write=False)
            st = await regs.rd(q_reg(0, R["ERS_Q_STATUS"]))
            if st & R["ERS_QSTATUS_ACTIVE"]:
                raise AssertionError(f"attempt {attempt}: Q_STATUS 0x{st:x} with ABORT_DONE "
                                     f"and ACTIVE")
            # Jobs not accepted at the abort stay in the ring and run after the re-enable.
            for job in drv.queues[0].pending:
                job.outcomes = None
                job.abort_window = False
            accepted = [job for job in (j, j2)
                        if all(job is not x for x in drv.queues[0].pending)]
            await reenable_queue(env, 0)
            new = decode_job(env, 0, tag + 3, 0, [rng.randint(0, v_max), 1])
            await drv.submit(0, [new])
            await drv.run_until_done()
            for job in (k, new):
                if job.cpl.status != CPL_OK:
                    raise AssertionError(f"attempt {attempt}: job 0x{job.tag:04x} of queue "
                                         f"{job.queue} status {job.cpl.status}, expected OK")
            trace = await dbg.read_trace()
            verdict, shift, line = self.judge(attempt, trace, j, accepted, nk, beats, head,
                                              (t_issue, t_resp, first_ar, offset))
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

    async def check_idle_engine(self, attempt, queues):
        """Nothing in flight: STATUS.IDLE and no queue active (so no codeword in the
        pipeline ahead of the attempt's first one)."""
        regs = self.env.regs
        st = await regs.rd(R["ERS_R_STATUS"])
        act = [await regs.rd(q_reg(q, R["ERS_Q_STATUS"])) & R["ERS_QSTATUS_ACTIVE"]
               for q in queues]
        if not st & R["ERS_STATUS_IDLE"] or any(act):
            raise AssertionError(f"attempt {attempt}: engine not idle at the start (STATUS "
                                 f"0x{st:x}, ACTIVE {act})")

    def judge(self, attempt, trace, j, accepted, nk, beats, head, times):
        """(corner reached, shift of the next attempt's write, summary line); raises on a
        wrong outcome or a byte written where none may be."""
        env = self.env
        mon = env.monitor
        t_issue, t_resp, first_ar, offset = times
        aborts = [e for e in trace if e.type == TEV["ABORT"] and e.queue == 0]
        if len(aborts) != 1:
            raise AssertionError(f"attempt {attempt}: {len(aborts)} ABORT trace entries of "
                                 f"queue 0, one expected: {[e.describe() for e in trace]}")
        tau = aborts[0].ts
        decs = [e for e in trace if e.type == TEV["CW_DECISION"]]
        dec_of = {(e.queue, e.tag, e.w2 & 0xFFFF): e for e in decs}
        # Outcomes of queue 0's accepted jobs: J and J2 end in the abort (ABORTED, or OK if
        # finished before it); a codeword decided after the abort, or never, is not written.
        errs = []
        if all(j is not a for a in accepted):
            raise AssertionError(f"attempt {attempt}: J, being read at the abort, not accepted")
        for job in accepted:
            cpl = getattr(job, "cpl", None)
            if cpl is None:
                errs.append(f"job 0x{job.tag:04x}: no completion")
                continue
            if cpl.status not in (CPL_ABORTED, CPL_OK):
                errs.append(f"job 0x{job.tag:04x}: status {cpl.status}")
            for c in range(job.desc.count):
                e = dec_of.get((0, job.tag, c))
                if e is not None and e.ts <= tau + 2:
                    continue  # decided before the abort: it may have been released
                if cpl.status == CPL_OK:
                    errs.append(f"job 0x{job.tag:04x} completed OK with codeword {c} "
                                f"decided after the abort (or discarded)")
                for lo, hi in cw_areas(job, c):
                    wr = strobed_bytes(mon, lo, hi)
                    if wr:
                        errs.append(f"job 0x{job.tag:04x} codeword {c} (decided "
                                    f"{'at ' + str(e.ts) if e else 'never'}, abort at "
                                    f"{tau}): {len(wr)} bytes written, first 0x{wr[0][1]:x} "
                                    f"in cycle {wr[0][0]}")
                    old = self.before_bytes(job, lo, hi)
                    got = env.mem.read(lo % env.mem.size, hi - lo)
                    if old is not None and got != old:
                        errs.append(f"job 0x{job.tag:04x} codeword {c}: memory at 0x{lo:x} "
                                    f"changed")
        if errs:
            raise AssertionError(f"attempt {attempt} (abort at timestamp {tau}): "
                                 + "; ".join(errs))
        target = dec_of.get((0, j.tag, 0))
        if target is None:
            # J's first codeword was cut by the abort before the solver: too early.
            shift = beats + nk
            return False, shift, (f"attempt {attempt}: abort at {tau} (offset {offset}), J's "
                                  f"first codeword not decided: next write {shift} later")
        earlier = [e for e in decs if e.ts < target.ts]
        if earlier:
            raise AssertionError(f"attempt {attempt}: decisions before the first codeword's "
                                 f"from an idle engine: {[e.describe() for e in earlier]}")
        rec = j.records[0]
        n_err, n_era = target.w2 >> 16 & 0xFF, target.w2 >> 24 & 0xFF
        if target.w3 & 1 or (n_err, n_era) != (rec.n_errors, 0) or 2 * n_err >= nk:
            raise AssertionError(f"attempt {attempt}: J's first decision {target.describe()}, "
                                 f"model record {rec}")
        d = target.ts
        lo, hi = d - beats - nk - 2, d - beats - 7
        solver = (d - beats - nk - 4, d - beats - 6)
        line = (f"attempt {attempt}: ABORT timestamp {tau}, J's first codeword decided at "
                f"{d}, in its solver {solver[0]}..{solver[1]}, abort window [{lo}, {hi}] "
                f"(write issued {t_issue - first_ar} cycles after its AR, answered "
                f"{t_resp - t_issue} cycles later); statuses of queue 0's accepted jobs "
                f"{[(f'0x{a.tag:04x}', a.cpl.status) for a in accepted]}, SQ head {head}")
        if lo <= tau <= hi:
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
