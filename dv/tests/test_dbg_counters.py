"""Monitor counters and trace after random traffic, against the monitor model: on two queues,
decode jobs with random errors, erasure-bitmap jobs with 2v+e up to n-k, uncorrectable
codewords of every reason the model finds (t+1 errors, more erasures than n-k), combine-and-
decode jobs with two and three copies, encode jobs, GF(2^8) and GF(2^10) profiles, all
submitted at once (one SQ doorbell per queue) and their completions consumed at once (one CQ
doorbell per queue), with random write-channel stalls. Between a snapshot before and one after
the traffic:
  * every event counter equals the model: codewords by opcode, corrected symbols, erasures,
    uncorrectables by reason, the corrected-symbol histogram, AXI beats (from the AXI
    monitor), no error, injection, discard or halt; the identities of the monitor chapter;
  * STALL_WRITE equals the cycles the port sampler saw WVALID high with WREADY low; every
    other stall count is at most CYCLES, and CYCLES lies between the snapshot writes' bounds;
  * occupancy: SQ_OCC_MAX and CQ_OCC_MAX equal the jobs per queue, SQ_OCC_SUM and CQ_OCC_SUM
    lie within the bounds the descriptor reads, completion writes and doorbell writes give;
    queues without traffic count nothing;
  * the trace: every entry matches a distinct event the model predicts for the jobs (type,
    queue, tag, details), no entry is unexplained, entries plus TRC_DROPS account for every
    predicted event (the write pointer, wrapped in boot), each job's entries follow its order
    and carry one slot, timestamps fit the AXI handshakes, TRACE_DROPS equals TRC_DROPS."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.dbg_traffic import codeword_plan, combine_job, decode_era_job, enc_job
from env.regmap import M
from model.dbg_model import (EVENT_COUNTERS, STALL_COUNTERS, CounterModel,
                             check_counter_identities, check_trace_order, check_trace_times,
                             job_trace_events, match_trace)
from model.top_model import PKGC


class CounterCheckError(AssertionError):
    pass


async def sample_w_stalls(dut, box):
    """Cycles with WVALID high and WREADY low, as the STALL_WRITE counter defines them."""
    while True:
        await RisingEdge(dut.core_clk)
        if box["on"] and dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 0:
            box["n"] += 1


@pyuvm.test()
class DbgCountersTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        t_max = env.params["T_MAX"]
        queues = (0, nq - 1)
        await fast_registers(env)
        await self.bring_up(queues=queues, sq_size=16, cq_size=16)
        mon = MonitorAccess(env)
        p0, p1 = env.profiles[0], env.profiles[1]
        t0, t1 = p0.t, p1.t

        def rand_plan(prof, count):
            out = []
            for _ in range(count):
                e = rng.randint(0, prof.nk)
                v = rng.randint(0, (prof.nk - e) // 2)
                out.append(codeword_plan(rng, prof, v, e))
            return out

        tag = iter(range(0xD000, 0xE000))
        jobs = {queues[0]: [], queues[1]: []}
        qa, qb = queues
        jobs[qa] += [
            decode_era_job(env, qa, next(tag), 0, [codeword_plan(rng, p0, rng.randint(0, t0), 0)
                                                  for _ in range(3)], bitmap=False),
            decode_era_job(env, qa, next(tag), 0, rand_plan(p0, 3)
                           + [codeword_plan(rng, p0, t0 + 1, 0),
                              codeword_plan(rng, p0, 0, p0.nk + 1),
                              codeword_plan(rng, p0, 1, p0.nk - 2)]),
            enc_job(env, qa, next(tag), 0, 2),
            combine_job(env, qa, next(tag), 0, 3,
                        [([1, 9, 40], [5], [7]), ([2], [3, 100, 200], []),
                         ([], [], list(range(t0)))]),
            combine_job(env, qa, next(tag), 0, 2, [([4, 50], [], [60])]),
        ]
        jobs[qb] += [
            decode_era_job(env, qb, next(tag), 1, rand_plan(p1, 2)
                           + [codeword_plan(rng, p1, t1 + 1, 0)]),
            enc_job(env, qb, next(tag), 1, 1),
            decode_era_job(env, qb, next(tag), 0, [codeword_plan(rng, p0, t0, 0),
                                                   codeword_plan(rng, p0, 0, 0)], bitmap=False),
            decode_era_job(env, qb, next(tag), 0, [codeword_plan(rng, p0, 2, p0.nk - 4)]),
        ]
        model = CounterModel(t_max)
        seq = 0
        for q in queues:
            for j in jobs[q]:
                j.sq_index_seq = seq
                seq += 1
                model.add_job(j)
        env.logger.info(f"model: {dict(model.totals)}")

        await mon.trace_clear()
        await mon.trace_ctrl(enable=True)
        box = {"on": False, "n": 0}
        sampler = cocotb.start_soon(sample_w_stalls(env.dut, box))
        env.mem.set_stalls(prob=0.2, max_run=4, channels=("w",))
        s1 = await mon.snap()
        box["on"] = True
        start = env.monitor.cycle
        off = await mon.ts_offset()
        doorbells = {}
        for q in queues:
            c0 = env.monitor.cycle
            await env.drv.submit(q, jobs[q])
            doorbells[q] = (c0, env.monitor.cycle)
        # Completions are consumed only once every entry of the queue has landed, with one CQ
        # head doorbell, so that each CQ's occupancy reaches the job count.
        cq_db = {}
        for q in queues:
            qm = env.drv.queues[q]
            last = (qm.cq_head + len(jobs[q]) - 1) % qm.cq_size
            phase = qm.phase ^ (1 if qm.cq_head + len(jobs[q]) - 1 >= qm.cq_size else 0)
            while True:
                raw = env.sb.mem.read(qm.cq_base + last * PKGC["CPL_BYTES"], PKGC["CPL_BYTES"])
                if raw[15] >> 7 == phase:
                    break
                await env.clk.core_cycles(100)
        for q in queues:
            c0 = env.monitor.cycle
            await env.drv.poll(q)
            cq_db[q] = (c0, env.monitor.cycle)
        await env.clk.core_cycles(200)
        box["on"] = False
        s2 = await mon.snap()
        env.mem.set_stalls(0)
        sampler.kill()
        model.add_axi(env.monitor, s1[0], s2[1])
        got = await mon.read_counters()
        errs = []
        want = model.expected(EVENT_COUNTERS + tuple(model.hist_names()))
        for n, v in want.items():
            if got[n] != v:
                errs.append(f"{n} = {got[n]}, model {v}")
        errs += check_counter_identities(got, t_max)
        if got["STALL_WRITE"] != box["n"]:
            errs.append(f"STALL_WRITE = {got['STALL_WRITE']}, port sampler {box['n']}")
        if box["n"] == 0:
            errs.append("no write-channel stall in the traffic: STALL_WRITE not exercised")
        lo_c, hi_c = s2[0] - s1[1], s2[1] - s1[0]
        if not lo_c <= got["CYCLES"] <= hi_c:
            errs.append(f"CYCLES = {got['CYCLES']}, expected {lo_c}..{hi_c}")
        errs += self.occupancy(env, got, jobs, doorbells, cq_db, start)
        errs += await self.trace(env, mon, got, jobs, off, start)
        stalls = {n: got[n] for n in STALL_COUNTERS}
        env.logger.info(f"counters: {got}")
        env.logger.info(f"stall counters: {stalls}")
        if errs:
            raise CounterCheckError(f"{len(errs)} monitor mismatches: " + "; ".join(errs[:20]))
        await self.finish()
        await normal_clocks(env)

    @staticmethod
    def occupancy(env, got, jobs, doorbells, cq_db, start):
        """SQ_OCC_* and CQ_OCC_* against the descriptor reads and completion writes seen."""
        errs = []
        mon = env.monitor
        slack = 8
        for q in range(env.params["N_QUEUES"]):
            names = [f"{n}{q}" for n in ("SQ_OCC_SUM", "SQ_OCC_MAX", "CQ_OCC_SUM",
                                          "CQ_OCC_MAX")]
            if q not in jobs:
                for n in names:
                    if got[n]:
                        errs.append(f"{n} = {got[n]} for a queue without a ring")
                continue
            qm = env.drv.queues[q]
            k = len(jobs[q])
            if got[f"SQ_OCC_MAX{q}"] != k:
                errs.append(f"SQ_OCC_MAX{q} = {got[f'SQ_OCC_MAX{q}']}, expected {k} (one "
                            f"doorbell for {k} descriptors)")
            if got[f"CQ_OCC_MAX{q}"] != k:
                errs.append(f"CQ_OCC_MAX{q} = {got[f'CQ_OCC_MAX{q}']}, expected {k} (consumed "
                            f"at once)")
            lo = hi = 0
            for j in jobs[q]:
                last = qm.desc_addr(j.sq_index) % (1 << 40) + PKGC["DESC_BYTES"] - 1
                beats = [b.cycle for b in mon.r if b.id == PKGC["RS_DESC"] and b.cycle >= start
                         and b.lo <= last < b.hi]
                if not beats:
                    errs.append(f"queue {q}: descriptor {j.sq_index} never read")
                    continue
                lo += beats[0] - doorbells[q][1]
                hi += beats[0] + slack - doorbells[q][0]
            if not lo <= got[f"SQ_OCC_SUM{q}"] <= hi:
                errs.append(f"SQ_OCC_SUM{q} = {got[f'SQ_OCC_SUM{q}']}, expected {lo}..{hi}")
            base = qm.cq_base % (1 << 40)
            top = base + qm.cq_size * PKGC["CPL_BYTES"]
            aws = [i for i, a in enumerate([a for a in mon.aw if a.id == PKGC["WC_CPL"]])
                   if base <= a.addr % (1 << 40) < top]
            bs = [b for b in mon.b if b.id == PKGC["WC_CPL"]]
            lands = [bs[i].cycle for i in aws if i < len(bs) and bs[i].cycle >= start]
            lo = sum(cq_db[q][0] - c - slack for c in lands)
            hi = sum(cq_db[q][1] - c for c in lands)
            if len(lands) != k or not lo <= got[f"CQ_OCC_SUM{q}"] <= hi:
                errs.append(f"CQ_OCC_SUM{q} = {got[f'CQ_OCC_SUM{q}']}, expected {lo}..{hi} "
                            f"({len(lands)} entries landed)")
        return errs

    @staticmethod
    async def trace(env, mon, got, jobs, off, start):
        errs = []
        st = await mon.trace_status()
        drops = await mon.rd(M["R_TRC_DROPS"])
        entries = await mon.read_trace(st)
        events = []
        for q, lst in jobs.items():
            for j in lst:
                events += job_trace_events(j, env.drv.queues[q].sq_size)
        pairs, extra, missing = match_trace(entries, events)
        depth = env.params["TRACE_DEPTH"]
        written = len(events) - drops
        for en in extra[:6]:
            errs.append(f"trace entry without a model event: {en.describe()}")
        if st["ptr"] != written % depth or st["wrapped"] != int(written >= depth):
            errs.append(f"TRC_STATUS pointer {st['ptr']} wrapped {st['wrapped']}: "
                        f"{len(events)} events, {drops} dropped, depth {depth}")
        if not st["wrapped"] and len(missing) != drops:
            errs.append(f"{len(missing)} model events missing from the trace, TRC_DROPS "
                        f"{drops}: first {[m.describe() for m in missing[:4]]}")
        if got["TRACE_DROPS"] != drops:
            errs.append(f"TRACE_DROPS counter {got['TRACE_DROPS']}, TRC_DROPS {drops}")
        errs += check_trace_order(pairs, PKGC["N_JOBS"])
        errs += check_trace_times(pairs, env.monitor, off, env.drv.queues, jobs,
                                  lambda j: j.prof.cw_bytes, after=start)
        env.logger.info(f"trace: {len(entries)} entries read, {len(pairs)} matched, "
                        f"{len(events)} events predicted, {drops} dropped, status {st}")
        return errs

