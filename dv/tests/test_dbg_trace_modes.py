"""Trace modes, with only CW_DECISION events recorded (TRC_CTRL.EVENT_MASK), so that every
entry is known: a decode job of TRACE_DEPTH + 4 codewords (boot RS(255,247); enterprise, to fill
1024 entries quickly, RS(32,24) in profile 2; 0..t errors):
  * wrap (STOP_FULL 0): the pointer ends at 4 with WRAPPED set and STOPPED clear; entries 0..3
    hold the decisions of codewords TRACE_DEPTH..TRACE_DEPTH+3, the others those of their own
    index; read from the pointer the timestamps never decrease;
  * after TRC_CLEAR (pointer 0, flags clear), stop when full (STOP_FULL 1): the same job again
    fills entries 0..TRACE_DEPTH-1 with codewords 0..TRACE_DEPTH-1, then the pointer is 0 with
    WRAPPED and STOPPED set, TRC_DROPS 0 (events while stopped are ignored, not dropped);
  * stopped, a further job records nothing;
  * TRC_CLEAR keeps the RAM (entry 0 still holds the last job's codeword 0), clears the flags,
    and recording resumes at entry 0; with ENABLE clear nothing is recorded.
Entries are compared with the model's decision events (queue, tag, codeword index, n_err,
n_era, uncorrectable, reason); in the enterprise configuration a sample of entries around the
wrap point and the ends is read (1024 entries take long to read), in boot all of them."""

import copy

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.regmap import M
from env.stimulus import decode_job
from model.dbg_model import TEV, job_trace_events
from model.top_model import Profile

SHORT = Profile(0, 32, 24)  # RS(32,24) in GF(2^8): two beats per codeword at 16 lanes


class TraceModeError(AssertionError):
    pass


def again(env, job, tag):
    """The same job (same buffers, same expected output) under a new tag."""
    j = copy.copy(job)
    j.desc = copy.copy(job.desc)
    j.desc.tag = tag
    j.tag = tag
    return j


@pyuvm.test()
class DbgTraceModesTest(ErsBaseTest):
    budget_cycles = 2_500_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        mon = MonitorAccess(env)
        depth = env.params["TRACE_DEPTH"]
        pi = 0
        if depth > 64:
            # 1024 entries: a short code (two beats per codeword) fills the trace in a few
            # thousand cycles.
            pi = 2
            env.profiles[pi] = SHORT
            await env.drv.set_profile(pi, SHORT)
        t = env.profiles[pi].t
        sq = env.drv.queues[0].sq_size
        n = depth + 4
        dec = TEV["CW_DECISION"]
        base = decode_job(env, 0, 0xA000, pi, [rng.randint(0, t) for _ in range(n)], 0, 0)
        errs = []

        def expect(job):
            return job_trace_events(job, sq, types=(dec,))

        if depth > 64:
            sample = sorted({0, 1, 2, 3, 4, 5, depth // 2, depth - 2, depth - 1})
        else:
            sample = list(range(depth))

        async def check_entries(what, want):
            """want: RAM index -> expected event."""
            for i in sample:
                if i not in want:
                    continue
                en = await mon.read_entry(i)
                if en.key() != want[i].key():
                    errs.append(f"{what}: entry {en.describe()}, expected {want[i].describe()}")

        async def status_is(what, ptr, wrapped, stopped):
            st = await mon.trace_status()
            if (st["ptr"], st["wrapped"], st["stopped"]) != (ptr, wrapped, stopped):
                errs.append(f"{what}: TRC_STATUS pointer {st['ptr']} wrapped {st['wrapped']} "
                            f"stopped {st['stopped']}, expected {ptr}/{wrapped}/{stopped}")

        # Wrap.
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True, stop_full=False, types=(dec,))
        await self.run_jobs(0, [base])
        ev = expect(base)
        await status_is("wrap", 4, 1, 0)
        await check_entries("wrap", {i: ev[i + depth if i < 4 else i] for i in range(depth)})
        if depth <= 64:
            ents = await mon.read_trace()
            ts = [e.ts for e in ents]
            if any((b - a) % (1 << 32) >= 1 << 31 for a, b in zip(ts, ts[1:])):
                errs.append(f"wrap: timestamps from the pointer decrease: {ts}")
        if await mon.rd(M["R_TRC_DROPS"]):
            errs.append("wrap: drops counted for one decision every few cycles")
        # Stop when full.
        await mon.trace_clear()
        await status_is("after TRC_CLEAR", 0, 0, 0)
        await mon.trace_ctrl(enable=True, stop_full=True, types=(dec,))
        job_b = again(env, base, 0xA001)
        await self.run_jobs(0, [job_b])
        ev_b = expect(job_b)
        await status_is("stop when full", 0, 1, 1)
        await check_entries("stop when full", {i: ev_b[i] for i in range(depth)})
        if await mon.rd(M["R_TRC_DROPS"]):
            errs.append("stop when full: events after the stop counted as drops")
        # Stopped: nothing more.
        job_c = decode_job(env, 0, 0xA002, pi, [1, 0], 0, 0)
        await self.run_jobs(0, [job_c])
        await status_is("stopped, another job", 0, 1, 1)
        await check_entries("stopped, another job", {0: ev_b[0], depth - 1: ev_b[depth - 1]})
        # Clear keeps the RAM; recording resumes at 0.
        await mon.trace_clear()
        await status_is("second TRC_CLEAR", 0, 0, 0)
        await check_entries("RAM kept by TRC_CLEAR", {0: ev_b[0], 2: ev_b[2]})
        job_d = decode_job(env, 0, 0xA003, pi, [0, t], 0, 0)
        await self.run_jobs(0, [job_d])
        ev_d = expect(job_d)
        await status_is("after the clear", 2, 0, 0)
        await check_entries("after the clear", {0: ev_d[0], 1: ev_d[1], 2: ev_b[2]})
        # Disabled: nothing recorded.
        await mon.trace_ctrl(enable=False, stop_full=True, types=(dec,))
        job_e = decode_job(env, 0, 0xA004, pi, [0], 0, 0)
        await self.run_jobs(0, [job_e])
        await status_is("disabled", 2, 0, 0)
        await mon.trace_ctrl(enable=False)
        if errs:
            raise TraceModeError(f"{len(errs)} trace mismatches: " + "; ".join(errs[:12]))
        await self.finish()
