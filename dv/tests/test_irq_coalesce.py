"""Completion-interrupt coalescing against its count and timeout thresholds, on the first and
the last queue: one-codeword encode jobs with and without the descriptor's interrupt flag land
their completion entries; the coalescing model (dv/model/dbg_model.py) turns the cycles of the
entries' write responses into the cycles of the interrupt events (max(COUNT, 1) pending
entries that asked for an interrupt, or TIMEOUT cycles after the first of fewer, TIMEOUT 0 at
once), and every rising edge of irq_cq[q] must follow one event within the crossing's latency,
with no edge before its event and none without one. Each edge is acknowledged by a W1C of its
CQ_IRQ_STATUS bit. The thresholds are rewritten while the queue runs (at any time, not only
with a CQ_SIZE write), also with entries pending, where the new count applies to them."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units
from env.irq_watch import IrqWatcher
from env.regmap import R, make_field, q_reg
from env.stimulus import encode_job
from model.dbg_model import CoalesceModel, completion_landings
from model.top_model import PKGC

COUNT_MAX = R["ERS_Q_COAL_COUNT_MASK"]
NEVER = R["ERS_Q_COAL_TIMEOUT_MASK"]  # the longest timeout: not reached in this test


def coal_value(count, timeout):
    return make_field("Q_COAL_COUNT", count) | make_field("Q_COAL_TIMEOUT", timeout)


class CoalesceCheckError(AssertionError):
    pass


@pyuvm.test()
class IrqCoalesceTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*ENCODE_UNITS)
        env = self.env
        regs = env.regs
        nq = env.params["N_QUEUES"]
        queues = (0, nq - 1)
        await self.bring_up(queues=queues, sq_size=16, cq_size=32)
        clk_ratio = max(1, env.clk.reg_ps // env.clk.core_ps)
        # Crossing latency from the write response of the entry to the reg_clk pin: the
        # queue manager's event, the status register, the registered level and the
        # two-flop synchronizer (register block chapter), with margin.
        lat = 16 + 4 * clk_ratio
        # A COAL write reaches the core domain within one register access.
        wr_lat = 12 * clk_ratio
        await regs.wr(R["ERS_R_CQ_IRQ_ENABLE"], (1 << nq) - 1)
        watch = IrqWatcher(env, auto_clear=sum(1 << q for q in queues))
        tag = [0xC000]

        for q in queues:
            model = CoalesceModel(0, 0)
            flags = []  # interrupt flag of every job of q, in submission order
            writes = []  # (issue cycle, response cycle, count, timeout)
            qm = env.drv.queues[q]
            start = env.monitor.cycle

            async def coal(count, timeout):
                c0 = env.monitor.cycle
                await regs.wr(q_reg(q, R["ERS_Q_COAL"]), coal_value(count, timeout))
                writes.append((c0, env.monitor.cycle, count, timeout))

            async def jobs(irqs, gap=0):
                """Submit one-codeword encode jobs with the given interrupt flags (all at once,
                or one by one `gap` cycles apart) and wait for their completions."""
                batch = []
                for irq in irqs:
                    job = encode_job(env, q, tag[0], 0, 1)
                    tag[0] += 1
                    job.desc.irq = irq
                    flags.append(irq)
                    if gap:
                        await env.drv.submit(q, [job])
                        await env.clk.core_cycles(gap)
                    else:
                        batch.append(job)
                if batch:
                    await env.drv.submit(q, batch)
                await env.drv.run_until_done([q], interval=100)

            # Count threshold, timeout out of reach; jobs without the flag do not count.
            await coal(3, NEVER)
            await jobs([True], gap=300)
            await jobs([False, True], gap=300)
            await jobs([True, True, False, True], gap=300)
            await jobs([True] * 7, gap=300)
            # Timeout threshold: a single entry, then a few close together.
            await coal(4, 700)
            await jobs([True])
            await env.clk.core_cycles(1200)
            await jobs([True, True])
            await env.clk.core_cycles(1200)
            await jobs([True] * 6)
            await env.clk.core_cycles(1200)
            # Count 0 acts as 1; timeout 0 is at once.
            await coal(0, NEVER)
            await jobs([True, False, True], gap=300)
            await coal(5, 0)
            await jobs([True, True], gap=300)
            # A new count applied to entries already pending.
            await coal(COUNT_MAX, NEVER)
            await jobs([True, True], gap=300)
            await env.clk.core_cycles(300)
            await coal(2, NEVER)
            await env.clk.core_cycles(300)
            await coal(0, 0)
            await env.clk.core_cycles(lat + 50)

            lands = completion_landings(env.monitor, qm.cq_base, qm.cq_size * PKGC["CPL_BYTES"])
            lands = [c for c in lands if c >= start]
            if len(lands) != len(flags):
                raise CoalesceCheckError(f"queue {q}: {len(lands)} completion entries landed, "
                                         f"{len(flags)} jobs ran")
            # Replay landings and COAL writes in time order; a write takes effect somewhere
            # between its issue and its response: the model takes the response cycle and the
            # check allows the write's latency.
            evts = sorted([(c, 1, f) for c, f in zip(lands, flags)]
                          + [(w[1], 0, w) for w in writes], key=lambda e: (e[0], e[1]))
            fired_by_write = set()
            for cyc, kind, what in evts:
                if kind:
                    model.land(cyc, what)
                else:
                    before = len(model.events)
                    model.set(what[2], what[3], cyc)
                    fired_by_write.update(range(before, len(model.events)))
            model.advance(env.monitor.cycle)
            rises = [c for c in watch.cq_rises[q] if c >= start]
            errs = []
            # Each edge is acknowledged by a W1C; events closer than that round trip would
            # merge into one edge: the sequence above keeps them apart.
            close = [(a, b) for a, b in zip(model.events, model.events[1:]) if b - a < 4 * lat]
            if close:
                errs.append(f"test sequence: model events too close to tell apart {close[:3]}")
            if len(rises) != len(model.events):
                errs.append(f"{len(rises)} interrupt edges, model {len(model.events)} events")
            for i, (got, want) in enumerate(zip(rises, model.events)):
                lo = want - (wr_lat if i in fired_by_write else 0)
                if not lo <= got <= want + lat:
                    errs.append(f"edge {i} at cycle {got}, event at {want} "
                                f"(allowed {lo}..{want + lat})")
            if errs:
                raise CoalesceCheckError(
                    f"queue {q}: " + "; ".join(errs[:8]) + f"; entries landed at "
                    f"{[c - start for c in lands]} (flags {flags}), edges at "
                    f"{[c - start for c in rises]}, model "
                    f"{[c - start for c in model.events]}, relative to cycle {start}")
            env.logger.info(f"queue {q}: {len(rises)} coalesced interrupts for "
                            f"{sum(flags)} entries that asked, as the model predicts")
        watch.stop()
        await regs.wr(R["ERS_R_CQ_IRQ_ENABLE"], 0)
        await regs.wr(R["ERS_R_CQ_IRQ_STATUS"], (1 << nq) - 1)
        await self.finish()
