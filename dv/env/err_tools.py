"""Helpers of the AXI error, abort and queue tests: which job and stream an injected error
response hit (from the job's buffers and the rings, never from the design), the outcomes the
specification's error table allows for it, queue abort as software runs it, and the checks
shared by these tests (one completion per accepted descriptor in order, error cause bits)."""

from env.regmap import R, q_reg
from model.top_model import (CPL_ABORTED, CPL_OK, OP_REBUILD, PKGC, Outcome,
                             allowed_outcomes, error_outcome)

RS_DESC = PKGC["RS_DESC"]
RS_BITMAP = PKGC["RS_BITMAP"]
RS_COPY = (PKGC["RS_COPY0"], PKGC["RS_COPY1"], PKGC["RS_COPY2"])
WC_DATA = PKGC["WC_DATA"]
WC_STATUS = PKGC["WC_STATUS"]
WC_CPL = PKGC["WC_CPL"]
# A descriptor that fails its checks completes with one of these and reads and writes nothing
# (its buffers may overlap another job's).
DESC_CHECK_FAILS = tuple(PKGC[k] for k in ("CPL_BAD_OPCODE", "CPL_BAD_COUNT", "CPL_BAD_COPIES",
                                          "CPL_BAD_PROFILE"))


def read_areas(job):
    """(stream, lo, hi) byte ranges the job reads."""
    if getattr(job, "status", None) in DESC_CHECK_FAILS:
        return []
    d = job.desc
    p = job.prof
    out = []
    srcs = getattr(job, "srcs", None) or [job.src]
    length = d.count * (p.msg_bytes if job.codewords else p.cw_bytes)
    for i, a in enumerate(srcs):
        out.append((RS_COPY[i], a, a + length))
    if getattr(job, "bmp", 0):
        out.append((RS_BITMAP, job.bmp, job.bmp + d.count * p.bmp_bytes))
    if d.opcode == OP_REBUILD and d.n_list:
        # The position list of a rebuild job, read on the bitmap stream (2 bytes an entry).
        out.append((RS_BITMAP, job.plist, job.plist + 2 * d.n_list))
    return out


def write_areas(job):
    """(channel, lo, hi) byte ranges the job writes (data, status records)."""
    if getattr(job, "status", None) in DESC_CHECK_FAILS:
        return []
    d = job.desc
    out = [(WC_DATA, job.dst, job.dst + d.count * job.prof.cw_bytes)]
    if job.records:
        lo = job.dst + (job.rec_addr - d.dst)
        out.append((WC_STATUS, lo, lo + 8 * d.count))
    return out


def job_of_error(env, err, jobs_by_queue):
    """The (queue, job) an ErrorGiven hit, or None: a data read or write of a job, or the fetch
    of its descriptor (stream RS_DESC, the ring entry the beat covers)."""
    nb = env.mem.nb
    lo, hi = err.word, err.word + nb
    if err.side == "w":
        # A write burst covers several words: its first word and length decide.
        hi = err.word + (err.len + 1) * nb
    for q, jobs in jobs_by_queue.items():
        qm = env.drv.queues[q]
        for job in jobs:
            if err.side == "r" and err.id == RS_DESC:
                a = qm.desc_addr(job.sq_index) % env.mem.size
                # Tests that inject descriptor errors keep each job in its own ring entry.
                if a < hi and a + 32 > lo:
                    return q, job
                continue
            areas = read_areas(job) if err.side == "r" else write_areas(job)
            for sid, a, b in areas:
                if sid == err.id and a % env.mem.size < hi and b % env.mem.size > lo:
                    return q, job
    return None


def outcomes_from_errors(job, errors, aborted=False):
    """Outcomes of a job whose traffic got the given errors (ErrorGiven list): the first error
    wins, and which one the engine saw first is a matter of timing, so each is allowed; an
    abort may win too. A failed descriptor fetch ends the job before anything else (the
    dispatch checks' priority); a descriptor that fails its checks moves no data."""
    desc = [e for e in errors if e.side == "r" and e.id == RS_DESC]
    if desc:
        return list(dict.fromkeys(error_outcome("r", RS_DESC, e.resp, tag=0) for e in desc))
    if job.status != CPL_OK:
        outs = [Outcome(job.status)]
    else:
        outs = [error_outcome(e.side, e.id, e.resp) for e in errors] or [Outcome(CPL_OK)]
    if aborted:
        outs.append(Outcome(CPL_ABORTED))
    return list(dict.fromkeys(outs))


def attach_error_prediction(env, jobs_by_queue):
    """Before each completion is checked, set the job's allowed outcomes from the errors the
    memory gave to its traffic (completion entry writes excluded) and an abort it was caught
    in."""
    def predict(qm, job):
        mine = []
        for e in env.mem.errors_given:
            if e.side == "w" and e.id == WC_CPL:
                continue
            hit = job_of_error(env, e, jobs_by_queue)
            if hit is not None and hit[1] is job:
                mine.append(e)
        job.outcomes = outcomes_from_errors(job, mine, getattr(job, "abort_window", False))
    env.sb.predict = predict


async def abort_queue(env, q, consume=True, max_cycles=60_000, write=True):
    """Write Q_CTRL.ABORT (unless already written), keep consuming the CQ (an abort needs CQ
    space) and wait for Q_STATUS.ABORT_DONE; returns the SQ head then (every descriptor before
    it was accepted)."""
    regs = env.regs
    if write:
        await regs.wr(q_reg(q, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ABORT"])
    waited = 0
    while True:
        st = await regs.rd(q_reg(q, R["ERS_Q_STATUS"]))
        if st & R["ERS_QSTATUS_ABORT_DONE"]:
            break
        if consume:
            await env.drv.poll(q)
        await env.clk.core_cycles(100)
        waited += 100
        if waited > max_cycles:
            tails = [await regs.rd(q_reg(k, R["ERS_Q_CQ_TAIL"])) for k in env.drv.queues]
            raise AssertionError(f"queue {q}: no ABORT_DONE {waited} cycles after the abort "
                                 f"(Q_STATUS 0x{st:x}; {env.describe()}; CQ_TAIL of the "
                                 f"queues {tails})")
    if consume:
        await env.drv.poll(q)
    return await regs.rd(q_reg(q, R["ERS_Q_SQ_HEAD"]))


async def reenable_queue(env, q):
    """Clear ABORT_DONE and enable the queue again."""
    await env.regs.wr(q_reg(q, R["ERS_Q_STATUS"]), R["ERS_QSTATUS_ABORT_DONE"])
    st = await env.regs.rd(q_reg(q, R["ERS_Q_STATUS"]))
    if st & R["ERS_QSTATUS_ABORT_DONE"]:
        raise AssertionError(f"queue {q}: ABORT_DONE not cleared by its W1C (0x{st:x})")
    await env.regs.wr(q_reg(q, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ENABLE"])


def mark_abort_window(env, q):
    """Every job of queue q outstanding now may be ended by the abort."""
    for job in env.drv.queues[q].pending:
        job.abort_window = True
        outs = list(allowed_outcomes(job))
        if Outcome(CPL_ABORTED) not in outs:
            outs.append(Outcome(CPL_ABORTED))
        job.outcomes = outs


def check_completed(env, jobs, statuses=None):
    """Every job completed once (the driver checked the ring order); optionally the status
    each one reported."""
    errs = []
    for job in jobs:
        cpl = getattr(job, "cpl", None)
        if cpl is None:
            errs.append(f"job 0x{job.tag:04x}: no completion")
        elif statuses is not None and job.tag in statuses and cpl.status != statuses[job.tag]:
            errs.append(f"job 0x{job.tag:04x}: status {cpl.status}, expected "
                        f"{statuses[job.tag]}")
    if errs:
        raise AssertionError("; ".join(errs))


async def check_err_cause(env, bits, when, clear=True):
    """ERR_CAUSE has the bits and IRQ_STATUS.ERROR is set; both cleared afterwards."""
    cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
    irq = await env.regs.rd(R["ERS_R_IRQ_STATUS"])
    if cause & bits != bits or not irq & R["ERS_IRQ_ERROR"]:
        raise AssertionError(f"{when}: ERR_CAUSE 0x{cause:x}, IRQ_STATUS 0x{irq:x}; cause bits "
                             f"0x{bits:x} and ERROR expected")
    if clear:
        await env.regs.wr(R["ERS_R_ERR_CAUSE"], cause)
        await env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_ERROR"])


# A job failed by a write error issues no read burst from the cycle after the error's B
# handshake (queue manager chapter, "Errors and abort"; data mover chapter, "Failed jobs"): a
# burst granted up to that cycle leaves the AR skid buffer within two cycles while ARREADY is
# high, and the job's mark may pass one more register between the engines.
ERR_READ_ALLOWANCE = 3


def job_bursts(env, job, side):
    """The job's AR (side "r": bursts of its read streams over its read areas) or AW (side
    "w": data and status-record bursts over its write areas) bursts, each with its index in
    the AXI monitor's list, in handshake order."""
    mon = env.monitor
    size = env.mem.size
    lst = mon.ar if side == "r" else mon.aw
    areas = read_areas(job) if side == "r" else write_areas(job)
    areas = [(sid, a % size, b % size) for sid, a, b in areas]
    out = []
    for i, bu in enumerate(lst):
        lo = (bu.addr % size) // mon.nb * mon.nb
        hi = lo + (bu.len + 1) * mon.nb
        if any(bu.id == sid and a < hi and b > lo for sid, a, b in areas):
            out.append((i, bu))
    return out


def first_error_b(env, job):
    """The cycle of the first B handshake with an error response (SLVERR, DECERR) of one of
    the job's write bursts, or None."""
    mon = env.monitor
    b_cycles = mon.b_cycle_of()
    bad = {(b.id, b.cycle) for b in mon.b if b.resp >= 2}
    hits = [b_cycles[i] for i, bu in job_bursts(env, job, "w") if (bu.id, b_cycles[i]) in bad]
    return min(hits) if hits else None


def check_write_error_cut(env, job, cpl_addr, allow=ERR_READ_ALLOWANCE):
    """A job failed by a write error (the architecture's error table: no new reads or writes
    for it, completion after the drain): no AR of its read streams later than `allow` cycles
    after the first B handshake with an error among its bursts, and its completion entry (the
    AW of the completion channel at `cpl_addr`) issued after the B response of every write
    burst of the job and the last R beat of every read burst of it. Returns mismatches."""
    mon = env.monitor
    size = env.mem.size
    errs = []
    tag = f"job 0x{job.tag:04x}"
    err_cycle = first_error_b(env, job)
    if err_cycle is None:
        return [f"{tag}: no B response with an error among its write bursts"]
    late = [bu for _, bu in job_bursts(env, job, "r") if bu.cycle > err_cycle + allow]
    if late:
        bu = late[0]
        errs.append(f"{tag}: {len(late)} read bursts after the write error's B response in "
                    f"cycle {err_cycle} (first: ARID {bu.id} at 0x{bu.addr:x} in cycle "
                    f"{bu.cycle})")
    # The entry's burst starts in the bus beat that holds the entry's first byte (in the wide
    # configuration an entry is half a beat, and its AW may name the beat's first byte). Called
    # once the job has completed and before any later entry of its queue: the last such AW is
    # the job's (an earlier entry may share the beat).
    nb = env.mem.nb
    cpl = [bu for bu in mon.aw
           if bu.id == WC_CPL and (bu.addr % size) // nb == (cpl_addr % size) // nb]
    if not cpl:
        return errs + [f"{tag}: no completion entry write at 0x{cpl_addr % size:x}"]
    c = cpl[-1].cycle
    b_cycles = mon.b_cycle_of()
    for i, bu in job_bursts(env, job, "w"):
        if b_cycles[i] is None or b_cycles[i] >= c:
            errs.append(f"{tag}: completion entry AW in cycle {c}, before the B response of "
                        f"its write burst AWID {bu.id} at 0x{bu.addr:x} (cycle "
                        f"{b_cycles[i]})")
            break
    areas = [(sid, a % size, b % size) for sid, a, b in read_areas(job)]
    last_r = max((b.cycle for b in mon.r if any(
        b.id == sid and a < b.hi % size and bb > b.lo % size for sid, a, bb in areas)),
        default=0)
    if last_r >= c:
        errs.append(f"{tag}: completion entry AW in cycle {c}, before its last read beat in "
                    f"cycle {last_r}")
    return errs
