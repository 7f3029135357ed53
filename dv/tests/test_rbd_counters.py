"""Monitor counters and trace of rebuild traffic, against the monitor model (Architecture,
"Rebuild path", counters and trace): rebuild jobs whose codewords are rebuilt, rebuilt with
e = n-k (unchecked), fallen back and corrected, fallen back and uncorrectable (degree failure
or root count as the model decides), on both shipped profiles, beside a decode job and an
encode job, all on one queue with one doorbell. Between a snapshot before and one after the
traffic:
  * CW_REBUILT, CW_FALLBACK and CW_UNCHECKED (snapshot indices 25, 26, 27) count the rebuilt,
    fallen-back and unchecked decisions; a rebuilt decision counts in CW_DECODED, ERASURES
    and HIST[0]; a fallback like a decode decision (HIST[v] or HIST_UNC and its reason);
    every other event counter and the AXI beats as the model says; the counter identities;
  * the trace, recording CW_DECISION events only (the traffic is sized to the configuration's
    trace depth): one entry per codeword, in each job's order, word 3 bits 6:4 carrying the
    record's rebuilt, fallback and unchecked flags; no entry unexplained, none missing."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, REBUILD_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.stimulus import decode_job, describe_rebuild, encode_job, rebuild_job, rebuild_positions
from model.dbg_model import (EVENT_COUNTERS, REBUILD_COUNTERS, TEV, CounterModel,
                             check_counter_identities, check_trace_order, job_trace_events,
                             match_trace)
from model.top_model import PKGC


@pyuvm.test()
class RbdCountersTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        env = self.env
        rng = env.rng
        t_max = env.params["T_MAX"]
        depth = env.params["TRACE_DEPTH"]
        await self.bring_up()
        mon = MonitorAccess(env)
        p0, p1 = env.profiles[0], env.profiles[1]
        e0 = p0.nk - 4
        jobs = [
            rebuild_job(env, 0, 0x5C00, 0, rebuild_positions(rng, p0, e0), [0, 1, 2, 3]),
            rebuild_job(env, 0, 0x5C01, 0, rebuild_positions(rng, p0, p0.nk), [0, 0]),
            decode_job(env, 0, 0x5C02, 0, [1, p0.t + 1]),
            rebuild_job(env, 0, 0x5C03, 1, rebuild_positions(rng, p1, 2), [0, 1, p1.t]),
            encode_job(env, 0, 0x5C04, 0, 1),
            rebuild_job(env, 0, 0x5C05, 1, rebuild_positions(rng, p1, p1.nk), [1]),
            rebuild_job(env, 0, 0x5C06, 0, [], [0, 1]),
        ]
        decisions = sum(len(j.records) for j in jobs)
        if decisions > depth:
            raise AssertionError(f"{decisions} decisions for a trace of {depth} entries")
        model = CounterModel(t_max)
        for j in jobs:
            model.add_job(j)
            if j.desc.opcode == PKGC["OP_REBUILD"]:
                env.logger.info(describe_rebuild(j))
        env.logger.info(f"model: {dict(model.totals)}")
        for name in REBUILD_COUNTERS:
            if not model.totals[name]:
                raise AssertionError(f"the traffic gives no {name} event")
        if not model.totals["HIST_UNC"]:
            raise AssertionError("the traffic gives no uncorrectable decision")
        dec = TEV["CW_DECISION"]
        require_units(*REBUILD_UNITS, *ENCODE_UNITS, "dbg")
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True, types=[dec])
        s1 = await mon.snap()
        await env.drv.submit(0, jobs)
        await env.drv.run_until_done([0])
        await env.clk.core_cycles(200)
        s2 = await mon.snap()
        model.add_axi(env.monitor, s1[0], s2[1])
        got = await mon.read_counters()
        errs = []
        want = model.expected(EVENT_COUNTERS + REBUILD_COUNTERS + tuple(model.hist_names()))
        for n, v in want.items():
            if got[n] != v:
                errs.append(f"{n} = {got[n]}, model {v}")
        errs += check_counter_identities(got, t_max)
        st = await mon.trace_status()
        entries = await mon.read_trace(st)
        events = []
        for j in jobs:
            events += job_trace_events(j, env.drv.queues[0].sq_size, types=[dec])
        pairs, extra, missing = match_trace(entries, events)
        for en in extra[:6]:
            errs.append(f"trace entry without a model event: {en.describe()}")
        for ev in missing[:6]:
            errs.append(f"model event missing from the trace: {ev.describe()}")
        errs += check_trace_order(pairs, PKGC["N_JOBS"])
        env.logger.info(f"counters: { {n: got[n] for n in want} }")
        env.logger.info(f"trace: {len(entries)} entries, {len(pairs)} matched, "
                        f"{len(events)} predicted")
        if errs:
            raise AssertionError(f"{len(errs)} monitor mismatches: " + "; ".join(errs[:20]))
        await self.finish()
