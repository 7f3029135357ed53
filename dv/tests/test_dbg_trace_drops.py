"""Trace drop counting under a burst of events: every queue gets a run of descriptors that fail
their checks (bad opcode, count 0), which move no data and so flow at the dispatch rate, each
giving a descriptor-accepted, a dispatch and a completion event, mixed with one-codeword decode
jobs; all of it submitted with the engine disabled, then released at once, every event type
recorded, wrap mode. The monitor model predicts every event; checked:
  * every entry matches a distinct predicted event (none unexplained), and the entries written
    plus TRC_DROPS account for every event: the pointer (and WRAPPED) follow from the number
    of events minus the drops;
  * the TRACE_DROPS counter of the period equals TRC_DROPS; ERR_CAUSE.TRACE_DROP is set if and
    only if an event was dropped, and clears by W1C;
  * nothing stalled: every job completes with the scoreboard's checks.
The number of drops the burst produced is printed."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.regmap import M, R
from env.stimulus import decode_job
from model.dbg_model import job_trace_events, match_trace
from model.top_model import OP_DECODE, PKGC, Descriptor, JobExpect


class TraceDropError(AssertionError):
    pass


@pyuvm.test()
class DbgTraceDropsTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        nq = env.params["N_QUEUES"]
        depth = env.params["TRACE_DEPTH"]
        per_q = 6 if nq > 2 else 10
        await fast_registers(env)
        await self.bring_up(queues=range(nq), sq_size=16, cq_size=16)
        mon = MonitorAccess(env)
        prof0 = env.profiles[0]
        dst = env.memmap.data(64, "refused-descriptor destination")
        await env.regs.wr(R["ERS_R_ERR_CAUSE"], 0xF)
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True)
        await mon.snap()
        await env.drv.enable(False)
        jobs = {}
        seq = 0
        for q in range(nq):
            lst = []
            for i in range(per_q):
                tag = 0x7000 | q << 8 | i
                if i % 4 == 3:
                    job = decode_job(env, q, tag, 0, [1])
                else:
                    op, count, status = ((0, 1, PKGC["CPL_BAD_OPCODE"]) if i % 2 else
                                         (OP_DECODE, 0, PKGC["CPL_BAD_COUNT"]))
                    desc = Descriptor(op, 0, count, tag, src0=dst, dst=dst)
                    job = JobExpect(queue=q, tag=tag, desc=desc, prof=prof0, status=status)
                job.sq_index_seq = seq
                seq += 1
                lst.append(job)
            jobs[q] = lst
            await env.drv.submit(q, lst)
        await env.drv.enable(True)
        await env.drv.run_until_done()
        await env.clk.core_cycles(200)
        await mon.snap()
        got = await mon.read_counters(["TRACE_DROPS"])
        drops = await mon.rd(M["R_TRC_DROPS"])
        st = await mon.trace_status()
        entries = await mon.read_trace(st)
        events = []
        for q, lst in jobs.items():
            for j in lst:
                events += job_trace_events(j, env.drv.queues[q].sq_size)
        pairs, extra, missing = match_trace(entries, events)
        errs = [f"entry without a model event: {en.describe()}" for en in extra[:6]]
        written = len(events) - drops
        if st["ptr"] != written % depth or st["wrapped"] != int(written >= depth):
            errs.append(f"TRC_STATUS {st}: {len(events)} events, {drops} dropped, depth "
                        f"{depth}")
        if not st["wrapped"] and len(missing) != drops:
            errs.append(f"{len(missing)} events missing from the trace, TRC_DROPS {drops}")
        if got["TRACE_DROPS"] != drops:
            errs.append(f"TRACE_DROPS counter {got['TRACE_DROPS']}, TRC_DROPS {drops}")
        cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
        if bool(cause & R["ERS_ERR_TRACE_DROP"]) != bool(drops):
            errs.append(f"ERR_CAUSE 0x{cause:x} with {drops} drops")
        await env.regs.wr(R["ERS_R_ERR_CAUSE"], R["ERS_ERR_TRACE_DROP"] | R["ERS_ERR_JOB"])
        cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
        if cause & R["ERS_ERR_TRACE_DROP"]:
            errs.append("ERR_CAUSE.TRACE_DROP not cleared by W1C")
        await env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_ERROR"])
        await mon.trace_ctrl(enable=False)
        env.logger.info(f"burst: {len(events)} events, {drops} dropped, {len(entries)} entries "
                        f"read, status {st}")
        if errs:
            raise TraceDropError(f"{len(errs)} mismatches: " + "; ".join(errs[:12]))
        await self.finish()
        await normal_clocks(env)
