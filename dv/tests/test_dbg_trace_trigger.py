"""Stop-on-uncorrectable trigger (TRC_CTRL.TRIG_UNC, TRC_POST):
  * decisions only, TRC_POST 3: a decode job of 12 codewords in which codewords 5 and 7 are
    uncorrectable (more erasures than n-k): entries 0..5 are codewords 0..5, TRIGGERED is set,
    exactly three more entries (codewords 6..8) are written, then STOPPED; the pointer is 9, the
    second uncorrectable codeword does not retrigger, TRC_DROPS is 0, later codewords are not
    recorded; a TRC_CLEAR clears TRIGGERED and STOPPED;
  * every event type, TRC_POST 0: a job with one uncorrectable codeword (degree failure or
    root count: t+1 errors) after two correctable jobs: the entry before the pointer is that
    decision, every entry matches the model's events, no later decision or completion is
    recorded;
  * boot (16 entries), wrap mode: the trigger after the buffer wrapped, TRC_POST 2: the
    pointer and the entries around it as the wrap rule and the trigger give."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.dbg_traffic import codeword_plan, decode_era_job
from env.regmap import M
from env.stimulus import decode_job
from model.dbg_model import TEV, job_trace_events, match_trace


class TraceTriggerError(AssertionError):
    pass


@pyuvm.test()
class DbgTraceTriggerTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        mon = MonitorAccess(env)
        depth = env.params["TRACE_DEPTH"]
        prof = env.profiles[0]
        t = prof.t
        sq = env.drv.queues[0].sq_size
        dec = TEV["CW_DECISION"]
        errs = []

        async def status_is(what, ptr, wrapped, stopped, triggered):
            st = await mon.trace_status()
            got = (st["ptr"], st["wrapped"], st["stopped"], st["triggered"])
            if got != (ptr, wrapped, stopped, triggered):
                errs.append(f"{what}: TRC_STATUS pointer/wrapped/stopped/triggered {got}, "
                            f"expected {(ptr, wrapped, stopped, triggered)}")

        async def entries_are(what, want):
            for i, ev in want.items():
                en = await mon.read_entry(i)
                if en.key() != ev.key():
                    errs.append(f"{what}: entry {en.describe()}, expected {ev.describe()}")

        def unc_plan(n, bad):
            return [codeword_plan(rng, prof, 0, prof.nk + 1) if c in bad
                    else codeword_plan(rng, prof, rng.randint(0, t), 0) for c in range(n)]

        # Decisions only, three entries after the trigger.
        await mon.wr(M["R_TRC_POST"], 3)
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True, trig_unc=True, types=(dec,))
        job = decode_era_job(env, 0, 0xB100, 0, unc_plan(12, (5, 7)))
        if [r.uncorrectable for r in job.records] != [int(c in (5, 7)) for c in range(12)]:
            raise TraceTriggerError("model: the erasure-overflow codewords are not the only "
                                    "uncorrectable ones")
        await self.run_jobs(0, [job])
        ev = job_trace_events(job, sq, types=(dec,))
        await status_is("trigger, 3 after", 9, 0, 1, 1)
        await entries_are("trigger, 3 after", {i: ev[i] for i in range(min(9, depth))})
        if depth > 9:
            en = await mon.read_entry(9)
            if en.key() == ev[9].key():
                errs.append(f"codeword 9 recorded after the stop: {en.describe()}")
        if await mon.rd(M["R_TRC_DROPS"]):
            errs.append("drops counted while stopped")
        await mon.trace_clear()
        await status_is("after TRC_CLEAR", 0, 0, 0, 0)

        # Every event type, no entry after the trigger.
        await mon.wr(M["R_TRC_POST"], 0)
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True, trig_unc=True)
        jobs = [decode_job(env, 0, 0xB200, 0, [0, t], 0, 0),
                decode_job(env, 0, 0xB201, 0, [1], 0, 0)]
        bad = decode_job(env, 0, 0xB202, 0, [1, t + 1, 0], 0, 0)
        last = decode_job(env, 0, 0xB203, 0, [2], 0, 0)
        for i, j in enumerate(jobs + [bad, last]):
            j.sq_index_seq = i
        if not bad.records[1].uncorrectable:
            env.logger.info("t+1 errors decoded within the radius by the model: no trigger "
                            "from it; the part is skipped")
        else:
            await self.run_jobs(0, jobs)
            await self.run_jobs(0, [bad, last])
            st = await mon.trace_status()
            ents = await mon.read_trace(st)
            if not st["stopped"] or not st["triggered"]:
                errs.append(f"all types, POST 0: status {st}")
            if not ents or ents[-1].type != dec or ents[-1].tag != 0xB202 or \
                    ents[-1].w2 & 0xFFFF != 1:
                errs.append(f"all types, POST 0: last entry "
                            f"{ents[-1].describe() if ents else None}, expected the decision "
                            f"of job 0xB202 codeword 1")
            events = []
            for j in jobs + [bad, last]:
                events += job_trace_events(j, sq)
            _, extra, _ = match_trace(ents, events)
            for en in extra[:4]:
                errs.append(f"all types: entry without a model event: {en.describe()}")
            # The next job may be dispatched and read while the failing one is in the
            # pipeline, but its decision and completion come after the trigger.
            late = [e for e in ents if (e.tag == 0xB203 and e.type in (dec, TEV["COMPLETION"]))
                    or (e.tag == 0xB202 and e.type == dec and e.w2 & 0xFFFF == 2)]
            if late:
                errs.append(f"all types: entries after the trigger: {late[0].describe()}")

        # Boot: the trigger after a wrap.
        if depth <= 64:
            await mon.wr(M["R_TRC_POST"], 2)
            await mon.trace_clear()
            await mon.trace_ctrl(enable=True, trig_unc=True, types=(dec,))
            n = depth + 6
            k = depth + 2
            job = decode_era_job(env, 0, 0xB300, 0, unc_plan(n, (k,)))
            await self.run_jobs(0, [job])
            ev = job_trace_events(job, sq, types=(dec,))
            ptr = (k + 3) % depth
            await status_is("trigger after a wrap", ptr, 1, 1, 1)
            await entries_are("trigger after a wrap",
                              {i: ev[i + depth if i < ptr else i] for i in range(depth)})
        await mon.trace_ctrl(enable=False)
        await mon.trace_clear()
        if errs:
            raise TraceTriggerError(f"{len(errs)} mismatches: " + "; ".join(errs[:12]))
        await self.finish()
