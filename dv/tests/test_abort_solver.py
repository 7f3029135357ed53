"""The requirements' corner case "queue abort while a codeword sits in a solver", with the other
solver busy with another queue's codeword (enterprise; boot has one solver): queue 0 runs
one-codeword GF(2^10) decode jobs and the last queue one-codeword GF(2^8) ones, dispatched
alternately, so that the solvers, which alternate codewords, hold one codeword of each queue.
When a solver holds a queue-0 codeword and the other one a codeword of the other queue (seen
from the solvers' state and codeword context, used only to time the abort), software writes
Q_CTRL.ABORT; later attempts time the write from the codeword's first read beat with the
delays measured in the earlier ones. An attempt counts when the write reaches the queue
manager's register bus with the solvers so. After each abort, queue 0's jobs complete once
each, in order, as aborted (or OK if finished), ABORT_DONE is cleared and the queue re-enabled
with new jobs, until an attempt hits the corner case. Every job of the other queue completes
with correct data and records (the solver alternation and the in-order release kept); the
whole memory is checked at the end."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import RS_COPY, abort_queue, mark_abort_window, reenable_queue
from env.regmap import R, q_reg
from env.stimulus import decode_job
from model.top_model import CPL_ABORTED, PKGC

ATTEMPTS = 8
WATCH_CYCLES = 6000


@pyuvm.test()
class AbortSolverTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        dut = env.dut
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        ns = env.params["N_SOLVERS"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        try:
            solvers = [dut.u_kes_bank.g_solver[s].u_kes for s in range(ns)]
            for s in solvers:
                int(s.st.value), int(s.ctx_q.value)
            bus = dut.qm_bus
            int(bus.req.value), int(bus.addr.value)
        except (AttributeError, IndexError, ValueError) as exc:
            raise AssertionError(f"solver state or register bus not visible for timing the "
                                 f"abort: {exc!r}")
        pmask = (1 << PKGC["PROF_W"]) - 1
        ctrl = q_reg(0, R["ERS_Q_CTRL"])

        def holding():
            """Profile index of the codeword each solver holds (None: idle)."""
            return [((int(s.ctx_q.value) >> 2) & pmask) if int(s.st.value) else None
                    for s in solvers]

        def corner(h):
            return 1 in h and (ns == 1 or 0 in h)

        # A slow write channel backs the pipeline up: the Chien search and the buffer wait, so
        # the solvers hold their results long enough to overlap.
        env.mem.set_stalls(prob=0.6, max_run=10, channels=("aw", "w"))
        t0, t1 = env.profiles[0].t, env.profiles[1].t
        hit = None
        tag = 0
        mon = env.monitor
        offset = None  # abort write issue, in cycles after the codeword's first R beat
        for attempt in range(ATTEMPTS):
            q0_jobs = [decode_job(env, 0, 0xA00 + tag + i, 1, [rng.randint(0, t1)])
                       for i in range(4)]
            q1_jobs = [decode_job(env, q1, 0xB00 + tag + i, 0, [rng.randint(0, t0)])
                       for i in range(4)]
            tag += 4
            src = q0_jobs[0].src
            first_r = t_in = None
            r_seen = len(mon.r)
            # Both doorbells pipelined: the watch below starts before the codeword is read.
            for q, lst in ((0, q0_jobs), (q1, q1_jobs)):
                qm = drv.queues[q]
                for job in lst:
                    idx = qm.push(job)
                    env.sb.host_write(qm.desc_addr(idx), job.desc.pack())
                    env.sb.expect_job(job)
            doorbells = [("w", q_reg(q, R["ERS_Q_SQ_TAIL"]), drv.queues[q].sq_tail)
                         for q in (0, q1)]
            bell = cocotb.start_soon(env.regs.batch(doorbells))
            for _ in range(WATCH_CYCLES):
                await RisingEdge(dut.core_clk)
                for beat in mon.r[r_seen:]:
                    if first_r is None and beat.id == RS_COPY[0] and beat.lo <= src < beat.hi:
                        first_r = beat.cycle
                r_seen = len(mon.r)
                h = holding()
                if first_r is not None and t_in is None and 1 in h:
                    t_in = mon.cycle
                if offset is None and t_in is not None and corner(h):
                    break
                if offset is not None and first_r is not None and \
                        mon.cycle >= first_r + offset:
                    break
            else:
                await bell
                await drv.run_until_done()
                continue
            await bell
            mark_abort_window(env, 0)
            t_start = mon.cycle
            task = cocotb.start_soon(env.regs.wr(ctrl, R["ERS_QCTRL_ABORT"]))
            at_bus = t_bus = t_out = None
            for _ in range(2000):
                await RisingEdge(dut.core_clk)
                h = holding()
                if t_in is None and 1 in h:
                    t_in = mon.cycle
                if t_in is not None and t_out is None and 1 not in h:
                    t_out = mon.cycle
                if at_bus is None and bus.req.value and bus.we.value and \
                        int(bus.addr.value) == ctrl:
                    at_bus, t_bus = h, mon.cycle
                if task.done() and t_out is not None:
                    break
            await task
            env.logger.info(f"attempt {attempt}: abort written at cycle {t_start}, at the queue "
                            f"manager at {t_bus} with the solvers holding profiles {at_bus}; "
                            f"the queue-0 codeword read from {first_r}, in a solver "
                            f"{t_in}..{t_out}")
            if None not in (t_bus, t_in, t_out, first_r):
                # Aim the next write's arrival at the middle of the codeword's solver time.
                offset = (t_in - first_r) + (t_out - t_in) // 2 - (t_bus - t_start)
            await abort_queue(env, 0, write=False)
            for job in drv.queues[0].pending:
                job.outcomes = None
                job.abort_window = False
            await reenable_queue(env, 0)
            await drv.run_until_done()
            if at_bus is not None and corner(at_bus):
                hit = attempt
                break
        await self.finish()
        if hit is None:
            raise AssertionError(f"in {ATTEMPTS} attempts no abort reached the queue manager "
                                 f"while a solver held a queue-0 codeword (and the other one a "
                                 f"codeword of the other queue): corner case not reached")
        aborted = [j for j in drv.queues[0].completed if j.cpl.status == CPL_ABORTED]
        if not aborted:
            raise AssertionError("no queue-0 job completed as aborted")
