"""The requirements' corner case "queue abort while a codeword sits in a solver", with the other
solver busy with another queue's codeword (enterprise; boot has one solver).

A profile with n-k = 2*T_MAX on short codewords (n = n-k + P, k = P: a few beats per
codeword) is written through the profile registers for both queues at each attempt, GF(2^10)
and GF(2^8) in turn: a codeword's solver time (n-k iterations) exceeds its input time, so that
back-to-back codewords, dispatched alternately from queue 0's and the last queue's one-codeword
jobs, sit in the two solvers at once. The commit leaves the profile computing while both queues
prefetch, so that their first jobs wait for it and become eligible in one cycle (profile wait):
queue 0's codeword enters the idle bank first, the other queue's right after it. Software writes
Q_CTRL.ABORT for queue 0 timed from the AR of the queue's first codeword; later attempts shift
the write by what the earlier ones measured. Only ers_top's ports are visible, so whether the
abort reached the corner is proven from the AXI handshakes, the trace and the specification's
latencies, with bounds that hold whatever the stalls:
  * the abort's cycle is the ABORT trace entry's timestamp (the slots are marked the cycle
    after the write, the timestamp is the cycle after the event);
  * a codeword enters a solver at least one cycle after its last copy-0 R beat and stays there
    at least n-k cycles (e = 0), so it is still in its solver up to its last R beat + n-k;
  * a codeword's decision comes at least one cycle after it left its solver, so the codeword
    after it (pipeline order, the order of the last R beats) was in the other solver by its
    decision timestamp - 2 - (n-k), and the queue-0 codeword, taken by the bank before it,
    too; with one solver the next codeword is taken at the earliest n-k-1 cycles after it;
  * the trace timestamps meet the AXI monitor's cycles with an offset at most the smallest
    gap, over the test, between a traced decision and its codeword's first data W beat.
An attempt hits the corner when the abort falls between these bounds for a queue-0 codeword
and the other queue's codeword after it; that queue-0 job must complete as aborted. After each
abort, queue 0's jobs complete once each, in order, as aborted (or OK if finished), ABORT_DONE
is cleared and the queue re-enabled with new jobs. Every job of the other queue completes with
correct data and records (the solver alternation and the in-order release kept); the whole
memory is checked at the end."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.err_tools import RS_COPY, WC_DATA, abort_queue, mark_abort_window, reenable_queue
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.dbg_model import TEV
from model.top_model import CPL_ABORTED, Profile, profile_commit_ok

ATTEMPTS = 16
JOBS = 4
WATCH_CYCLES = 6000
A40 = (1 << 40) - 1


def last_r(mon, job):
    """(cycle of the last copy-0 R beat of the job's codeword, whether every word of it was
    read: an abort may cut the read short, the packer's dummy beats then come later); None
    when nothing of it was read."""
    lo, hi = job.src, job.src + job.prof.cw_bytes
    beats = [b for b in mon.r
             if b.id == RS_COPY[0] and (b.lo & A40) < hi and (b.hi & A40) > lo]
    if not beats:
        return None
    need = set(range(lo // mon.nb * mon.nb, hi, mon.nb))
    return max(b.cycle for b in beats), need <= {b.lo & A40 for b in beats}


def first_w(mon, job):
    """Cycle of the first data W beat (strobes set) of the job's codeword (None: none)."""
    lo, hi = job.dst, job.dst + job.prof.cw_bytes
    cyc = [b.cycle for b in mon.w
           if b.id == WC_DATA and b.strb and (b.lo & A40) < hi and (b.hi & A40) > lo]
    return min(cyc) if cyc else None


@pyuvm.test()
class AbortSolverTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        drv = env.drv
        rng = env.rng
        mon = env.monitor
        nq = env.params["N_QUEUES"]
        ns = env.params["N_SOLVERS"]
        t_max = env.params["T_MAX"]
        p = env.params["P"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        nk = 2 * t_max
        # One profile serves both queues, rewritten at each attempt (the field alternates);
        # the shipped ones are left alone where there is room.
        pidx = 2 if env.params["N_PROFILES"] > 2 else 0
        dbg = MonitorAccess(env)
        await dbg.trace_ctrl(enable=True, types=(TEV["ABORT"], TEV["CW_DECISION"]))
        ctrl = q_reg(0, R["ERS_Q_CTRL"])
        hit = None
        tag = 0
        self.off_hi = self.off_lo = None
        # abort write issue, in cycles after the AR of queue 0's first codeword, per field
        offsets = {0: 0, 1: 0}
        for attempt in range(ATTEMPTS):
            field = 1 - attempt % 2
            await dbg.trace_clear()
            # The commit leaves the profile computing for a few hundred cycles: both queues'
            # descriptors are prefetched meanwhile and their first jobs wait for the profile
            # (profile wait), so that both queues become eligible in one cycle and the round
            # robin alternates from the first grant: queue 0's codeword, then the other
            # queue's, into an idle solver bank.
            prof = Profile(field, nk + p, p, fcr=rng.randrange(1 << 8))
            if not profile_commit_ok(prof, t_max):
                raise AssertionError(f"{prof.name()} fails the commit check")
            await drv.set_profile(pidx, prof, wait=False)
            env.profiles[pidx] = prof
            q0_jobs = [decode_job(env, 0, 0xA00 + tag + i, pidx, [rng.randint(0, t_max)])
                       for i in range(JOBS)]
            q1_jobs = [decode_job(env, q1, 0xB00 + tag + i, pidx, [rng.randint(0, t_max)])
                       for i in range(JOBS)]
            tag += JOBS
            src = q0_jobs[0].src
            first_r = None
            ar_seen = len(mon.ar)
            nb = mon.nb
            for q, lst in ((0, q0_jobs), (q1, q1_jobs)):
                qm = drv.queues[q]
                for job in lst:
                    idx = qm.push(job)
                    env.sb.host_write(qm.desc_addr(idx), job.desc.pack())
                    env.sb.expect_job(job)
            doorbells = [("w", q_reg(q, R["ERS_Q_SQ_TAIL"]), drv.queues[q].sq_tail)
                         for q in (0, q1)]
            bell = cocotb.start_soon(env.regs.batch(doorbells))
            offset = offsets[field]
            for _ in range(WATCH_CYCLES):
                await RisingEdge(env.dut.core_clk)
                if first_r is None:
                    for bu in mon.ar[ar_seen:]:
                        a = (bu.addr & A40) // nb * nb
                        if bu.id == RS_COPY[0] and a <= src < a + (bu.len + 1) * nb:
                            first_r = bu.cycle
                            break
                    ar_seen = len(mon.ar)
                if first_r is not None and mon.cycle >= first_r + offset:
                    break
            else:
                raise AssertionError(f"attempt {attempt}: queue 0's first codeword not read "
                                     f"in {WATCH_CYCLES} cycles")
            await bell
            mark_abort_window(env, 0)
            t_issue = mon.cycle
            await env.regs.wr(ctrl, R["ERS_QCTRL_ABORT"])
            await abort_queue(env, 0, write=False)
            for job in drv.queues[0].pending:
                job.outcomes = None
                job.abort_window = False
            await reenable_queue(env, 0)
            await drv.run_until_done()
            # The other queue's job is the last grant, so that the round robin starts the
            # next attempt with queue 0.
            await drv.submit(q1, [decode_job(env, q1, 0xC00 + attempt, pidx, [1])])
            await drv.run_until_done()
            found = self.judge(attempt, await dbg.read_trace(), q0_jobs + q1_jobs, nk, ns,
                               t_issue, first_r)
            verdict, shift = found
            if verdict is not None:
                hit = verdict
                break
            offsets[field] = max(0, offset + shift)
        await self.finish()
        if hit is None:
            raise AssertionError(f"in {ATTEMPTS} attempts no abort was proven to come while a "
                                 f"solver held a queue-0 codeword (and the other one a "
                                 f"codeword of the other queue): corner case not reached")
        job = hit
        if job.cpl.status != CPL_ABORTED:
            raise AssertionError(f"job 0x{job.tag:04x}: its codeword was in a solver at the "
                                 f"abort, completion status {job.cpl.status}, expected "
                                 f"aborted")
        aborted = [j for j in drv.queues[0].completed if j.cpl.status == CPL_ABORTED]
        if not aborted:
            raise AssertionError("no queue-0 job completed as aborted")

    def judge(self, attempt, trace, jobs, nk, ns, t_issue, first_r):
        """(queue-0 job whose codeword was proven in a solver at the abort, with the other
        queue's next codeword in the other solver, or None; the shift of the next attempt's
        write towards the window of the earliest pair)."""
        env = self.env
        mon = env.monitor
        aborts = [e for e in trace if e.type == TEV["ABORT"] and e.queue == 0]
        if len(aborts) != 1:
            raise AssertionError(f"attempt {attempt}: {len(aborts)} ABORT trace entries of "
                                 f"queue 0, one expected: {[e.describe() for e in trace]}")
        tau = aborts[0].ts
        dec = {(e.queue, e.tag): e.ts for e in trace if e.type == TEV["CW_DECISION"]}
        rows = []
        # the offset is one constant for the whole test: the bounds of every attempt so far
        hi, lo = self.off_hi, self.off_lo
        for job in jobs:
            read = last_r(mon, job)
            w = first_w(mon, job)
            d = dec.get((job.queue, job.tag))
            if read is None:
                continue
            r, whole = read
            # pipeline order: the order of the last R beats (one read ID, in order)
            rows.append((r, job, d if whole else None, whole))
            if d is not None and w is not None:
                hi = w - d if hi is None else min(hi, w - d)
            if d is not None:
                # decision handshake at least n-k+2 cycles after the last R beat
                b = r + nk + 3 - d
                lo = b if lo is None else max(lo, b)
        if hi is None:
            raise AssertionError(f"attempt {attempt}: no traced decision with a data write")
        if lo is not None and lo > hi:
            raise AssertionError(f"attempt {attempt}: trace offset bounds {lo}..{hi} "
                                 f"inconsistent with the specification's latencies")
        self.off_hi, self.off_lo = hi, lo
        rows.sort(key=lambda x: x[0])
        wait = nk - 1 if ns == 1 else 0
        shift = 0
        aimed = False
        log = []
        for (r0, j0, _, whole0), (r1, j1, d1, whole1) in zip(rows, rows[1:]):
            if j0.queue != 0 or j1.queue == 0 or d1 is None or not (whole0 and whole1):
                continue
            low = d1 - nk - 1 - wait  # abort timestamp from here on: both in their solvers
            high = r0 + 1 + nk - hi  # ... and before this: the queue-0 one still in its own
            log.append(f"0x{j0.tag:04x}/0x{j1.tag:04x} [{low}, {high})")
            if low <= tau < high:
                env.logger.info(f"attempt {attempt}: abort at timestamp {tau} within "
                                f"[{low}, {high}) for queue-0 job 0x{j0.tag:04x} and job "
                                f"0x{j1.tag:04x} (offset {lo}..{hi}; issued at cycle "
                                f"{t_issue}, its AR {first_r})")
                return j0, 0
            if not aimed:
                # aim at the middle of the earliest pair's window (or where it would be)
                shift = (low + high) // 2 - tau
                aimed = True
        if not aimed:
            # no pair wholly read: the abort came too early and cut the reads short
            shift = 8
        env.logger.info(f"attempt {attempt}: abort at timestamp {tau}, pairs {log}, offset "
                        f"{lo}..{hi}; next write shifted by {shift}")
        return None, shift
