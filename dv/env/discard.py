"""Scenario of the tests of a failed job's codewords (the architecture chapter, "Codewords of a
failed job"; the monitor chapter; the queue manager's completions of failed and aborted jobs):
a 64-codeword RS decode job J of queue 0, with a two-codeword decode job J2 behind it, is hit in
mid-flight by a queue abort or by SLVERR on one copy-0 read beat, while the other queues run
decode and encode jobs (some dispatched ahead of J, some submitted once J reads, so they run
behind it); queue 0 runs a new job after the abort. The abort is written once codeword K-2 of
J has been written and codeword K wholly read, so that codewords decided before it, codewords
packed before it and decided after it, and codewords packed after it (discard) all occur. The
trace runs from before the traffic in stop-when-full mode; halt-on-failure (uncorrectable
codewords) is armed from the middle of J on, and J holds uncorrectable codewords before the
arm and around the failure point, so that discarded uncorrectable codewords meet an armed
halt.

What the ports show fixes the split of every failed job, then everything is exact:
  * reached: the codewords that reach a decision, from the copy-0 bytes the AXI port
    delivered for the job (model: codewords_reached; the reads must be a prefix of the
    source);
  * decided (m): from the trace: the job's CW_DECISION entries are codewords 0..reached-1
    once each, 0..m-1 with the model's decisions, m..reached-1 discarded (uncorrectable,
    reason UNC_DISCARDED, no counts); an abort written after codeword K-2's first data beat
    gives m >= K-1, a read error in codeword C gives m <= C (a codeword that has a byte in the
    error beat carries discard);
  * the decision's time: a decision traced after the ABORT entry (the slots fail in the cycle
    after the abort write) is discarded, one traced before it decided; for the read error, a
    decision traced after the job's AXI_ERROR entry (the command's completion, from which the
    queue manager marks the slot failed; a few cycles of slack) is discarded, one traced before
    it and of a codeword before the error beat decided;
  * completions: J (and J2 when aborted) with the failed status and zero counts, every other
    job OK and exact (scoreboard); data and records of a failed job only for codewords 0..m-1
    (each byte or record as before or the model's), nothing of the later ones written, no W
    strobe on them;
  * counters over the whole run (snapshots before and after): CW_DECODED, CW_ENCODED,
    CW_DISCARDED, SYM_CORRECTED, ERASURES, UNC_*, the histogram and the AXI counts equal the
    monitor model over every job with the splits; the identities of the monitor chapter;
  * trace: every entry is a distinct predicted event (decisions of the failed jobs as above,
    one AXI_ERROR per read command completed with an error response, a real one or the SLVERR
    of the dummy that closes a command cut short; the ABORT entry); every event of the failed
    jobs and the error and abort events present; other events missing only for drops
    (TRC_DROPS) or after the trace stopped full; each job's order and timestamps. A read
    command cut short by the failure is closed inside the read engine by a dummy entry: that
    is no AXI response, so only a command that an AXI R beat answered with an error response
    gets an AXI_ERROR entry;
  * halt: any halt is on an uncorrectable codeword decided before the failure (the guard
    resumes it and re-arms); none on a discarded one; HALTED clear at the end and ARM still
    set.
The trace records every event type in the enterprise configuration (1024 entries); in boot
(16 entries) only decisions, AXI errors and aborts, with the failure early in J (K = 4 for the
abort, the error in codeword 6) so that every entry of J and J2 fits; the counters are checked
in both. In boot, J2 is assumed dispatched before the failure (the test
submits it with J while the four job slots are free); in enterprise its dispatch entry says."""

import cocotb
from cocotbext.axi.constants import AxiResp

from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.err_tools import (RS_COPY, WC_DATA, abort_queue, check_completed, check_err_cause,
                           mark_abort_window, reenable_queue)
from env.regmap import M, R, q_reg
from env.stimulus import decode_job, encode_job
from model.dbg_model import (EVENT_COUNTERS, TEV, CounterModel, FailedSplit, TraceEvent,
                             check_counter_identities, check_trace_order, check_trace_times,
                             codewords_reached, copy0_delivered, discarded_detail,
                             job_trace_events, match_trace, split_from_trace)
from model.top_model import CPL_ABORTED, CPL_OK, PKGC, error_outcome

SLVERR = int(AxiResp.SLVERR)
J_CODEWORDS = 64


class DiscardScenario:
    """One run of the scenario; kind "abort" or "read_error"."""

    def __init__(self, test, kind):
        self.test = test
        self.env = env = test.env
        self.kind = kind
        p = env.params
        self.ent = p["P"] >= 16
        nq = p["N_QUEUES"]
        self.others = (nq - 1, 3) if nq > 4 else (nq - 1,)
        # Abort once codeword K-2 is written and codeword K read; read error inside codeword
        # C_ERR; halt armed (read error) after codeword K_ARM's first data beat.
        self.k_abort = 24 if self.ent else 4
        self.c_err = 30 if self.ent else 6
        self.k_arm = 12 if self.ent else 1
        self.types = None if self.ent else (TEV["CW_DECISION"], TEV["AXI_ERROR"], TEV["ABORT"])
        self.halts = []
        self.guard_stop = False
        self.errs = []
        self.seq = 0
        self.jobs = {}
        self.tag = 0x5000

    # -------------------------------------------------------------- jobs
    def _job(self, q, make):
        job = make(self.tag)
        self.tag += 1
        job.sq_index_seq = self.seq
        self.seq += 1
        self.jobs.setdefault(q, []).append(job)
        return job

    def _decode(self, q, errors):
        return self._job(q, lambda tag: decode_job(self.env, q, tag, 0, errors))

    def _encode(self, q, count):
        return self._job(q, lambda tag: encode_job(self.env, q, tag, 0, count))

    def _rand(self, n):
        t = self.env.profiles[0].t
        return [self.env.rng.randint(0, t) for _ in range(n)]

    def j_errors(self):
        """J's error counts: 0..t per codeword; t+1 (uncorrectable, as the model decides)
        before the halt is armed and around the failure point."""
        t = self.env.profiles[0].t
        errs = self._rand(J_CODEWORDS)
        if self.kind == "abort":
            k = self.k_abort
            unc = {1, k - 3} | {k + d for d in (0, 1, 2, 4, 7)}
        else:
            c = self.c_err
            unc = {1} | ({self.k_arm - 2} if self.ent else set()) | {c + d for d in
                                                                     (-2, -1, 0, 1, 3)}
        for i in unc:
            errs[i] = t + 1
        return errs

    # -------------------------------------------------------------- run
    async def run(self):
        env = self.env
        mon = env.monitor
        drv = env.drv
        await fast_registers(env)
        await self.test.bring_up(queues=(0,) + self.others, sq_size=16, cq_size=16)
        self.dbg = dbg = MonitorAccess(env)
        env.mem.set_stalls(prob=0.05, max_run=4)
        await dbg.trace_clear()
        await dbg.trace_ctrl(enable=True, stop_full=True, types=self.types)
        self.s1 = await dbg.snap()
        self.start = mon.cycle
        self.off = await dbg.ts_offset()
        # Ahead of J: an encode job per other queue (and a decode job in enterprise).
        first = {}
        for q in self.others:
            first[q] = [self._encode(q, 4 if self.ent else 2)]
            if self.ent:
                first[q].append(self._decode(q, self._rand(2)))
        self.j = j = self._decode(0, self.j_errors())
        self.j2 = j2 = self._decode(0, self._rand(2))
        cwb = j.prof.cw_bytes
        if self.kind == "read_error":
            lo = j.src + self.c_err * cwb + cwb // 2
            self.rule = env.mem.add_error("r", lo, lo + 1, SLVERR, ids=RS_COPY[0])
            j.outcomes = [error_outcome("r", RS_COPY[0], SLVERR)]
        for q in self.others:
            await drv.submit(q, first[q])
        await drv.submit(0, [j, j2])
        # Behind J: decode and encode jobs on the other queues once J reads.
        await self.wait_for(lambda: self.first_ar(j) is not None, "J's first copy-0 read")
        for q in self.others:
            await drv.submit(q, [self._decode(q, self._rand(3 if self.ent else 2)),
                                 self._encode(q, 3 if self.ent else 2),
                                 self._decode(q, self._rand(1))])
        guard = None
        if self.kind == "abort":
            k = self.k_abort
            await self.wait_for(lambda: mon.w_beat_with(j.dst + (k - 2) * cwb, WC_DATA) and
                                mon.r_beat_with(j.src + (k + 1) * cwb - 1, RS_COPY[0]),
                                f"codeword {k - 2} of J written, codeword {k} read")
            mark_abort_window(env, 0)
            await dbg.halt_arm()
            guard = cocotb.start_soon(self.halt_guard())
            self.abort_write = await dbg.wr(q_reg(0, R["ERS_Q_CTRL"]), R["ERS_QCTRL_ABORT"])
            await abort_queue(env, 0, write=False)
            for job in drv.queues[0].pending:
                job.outcomes = None
                job.abort_window = False
            await reenable_queue(env, 0)
            await drv.submit(0, [self._decode(0, self._rand(2))])
        else:
            await self.wait_for(lambda: mon.w_beat_with(j.dst + self.k_arm * cwb, WC_DATA),
                                f"codeword {self.k_arm} of J written")
            await dbg.halt_arm()
            guard = cocotb.start_soon(self.halt_guard())
        await self.test.finish()
        self.guard_stop = True
        await guard
        env.mem.set_stalls(0)
        await env.clk.core_cycles(200)
        self.s2 = await dbg.snap()
        await self.judge()
        await normal_clocks(env)
        if self.errs:
            raise AssertionError(f"{len(self.errs)} mismatches: " + "; ".join(self.errs[:24]))

    async def wait_for(self, cond, what, limit=200_000):
        waited = 0
        while not cond():
            await self.env.clk.core_cycles(4)
            waited += 4
            if waited > limit:
                raise AssertionError(f"{what}: not seen within {limit} cycles")

    def first_ar(self, job):
        nb = self.env.monitor.nb
        src = job.src
        for a in self.env.monitor.ar:
            lo = (a.addr % (1 << 40)) // nb * nb
            if a.id == RS_COPY[0] and lo <= src < lo + (a.len + 1) * nb:
                return a
        return None

    async def halt_guard(self):
        """Resume every halt (recording its codeword) and re-arm, until told to stop."""
        dbg = self.dbg
        while not self.guard_stop:
            await self.env.clk.core_cycles(100)
            if not (await dbg.halt_status())["halted"]:
                continue
            ctx = await dbg.rd(M["R_HALT_CTX"])
            tag = await dbg.rd(M["R_HALT_TAG"]) & 0xFFFF
            dec = await dbg.rd(M["R_HALT_DEC"])
            self.halts.append({"queue": ctx >> 24 & 7, "cw": ctx & 0xFFFF, "tag": tag,
                               "ok": dec & 1, "reason": dec >> 1 & 7,
                               "cycle": self.env.monitor.cycle})
            await dbg.halt_resume()
            await self.env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_HALT"])
            await dbg.halt_arm()

    # -------------------------------------------------------------- checks
    async def judge(self):
        env = self.env
        dbg = self.dbg
        mon = env.monitor
        errs = self.errs
        j, j2 = self.j, self.j2
        every = [x for q in self.jobs for x in self.jobs[q]]
        check_completed(env, every)
        failed = [j, j2] if self.kind == "abort" else [j]
        want = {j.tag: CPL_ABORTED if self.kind == "abort" else j.outcomes[0].status}
        if self.kind == "abort":
            want[j2.tag] = CPL_ABORTED
        for x in every:
            st = want.get(x.tag, CPL_OK)
            if x.cpl.status != st:
                errs.append(f"job 0x{x.tag:04x} (queue {x.queue}): status {x.cpl.status}, "
                            f"expected {st}")
        if self.kind == "read_error" and self.rule.hits != 1:
            errs.append(f"read error rule hit {self.rule.hits} times, once expected")
        st = await dbg.trace_status()
        drops = await dbg.rd(M["R_TRC_DROPS"])
        entries = await dbg.read_trace(st)
        # The split of each failed job.
        for f in failed:
            delivered, worst, e = copy0_delivered(mon, f, self.start)
            errs += [f"job 0x{f.tag:04x}: {x}" for x in e]
            disp = [x for x in entries if x.type == TEV["JOB_DISPATCHED"] and
                    (x.queue, x.tag) == (f.queue, f.tag)]
            traffic = (disp[0].w2 >> 24) == 0 if disp else True
            total = f.desc.count * f.prof.cw_bytes
            split = FailedSplit(f.cpl.status, traffic=traffic, delivered=delivered)
            if traffic:
                split.reached = codewords_reached(delivered, f.desc.count, f.prof.cw_bytes)
                if worst >= 2:
                    split.axi_errors = [(worst, RS_COPY[0])]
                split.decided, e = split_from_trace(entries, f, split.reached)
                errs += e
            elif delivered:
                errs.append(f"job 0x{f.tag:04x}: aborted at its dispatch, {delivered} source "
                            f"bytes read")
            f.failure = split
            errs += env.sb.check_failed_job(f, split.decided, mon)
        sj = j.failure
        cwb = j.prof.cw_bytes
        if self.kind == "abort":
            if sj.decided < self.k_abort - 1:
                errs.append(f"J: {sj.decided} codewords decided before the abort, but codeword "
                            f"{self.k_abort - 2}'s data were written before the abort write")
            ref = [x for x in entries if x.type == TEV["ABORT"] and x.queue == 0]
            for f in failed:
                self.check_times(entries, f, ref, 1, f.desc.count)
        else:
            given = [g for g in env.mem.errors_given if g.side == "r"]
            c_first = 0
            if len(given) != 1:
                errs.append(f"{len(given)} read errors given, one expected")
            else:
                c_first = max(0, given[0].word - j.src % env.mem.size) // cwb
                if sj.decided > c_first:
                    errs.append(f"J: codewords up to {sj.decided - 1} traced as decided, but "
                                f"codeword {c_first} has a byte in the error beat (discard)")
            ref = [x for x in entries if x.type == TEV["AXI_ERROR"] and
                   (x.queue, x.tag) == (j.queue, j.tag)]
            self.check_times(entries, j, ref, 4, c_first)
        env.logger.info(
            "DISCARD " + ", ".join(
                f"job 0x{f.tag:04x}: {f.failure.delivered} of {f.desc.count * cwb} source bytes "
                f"read, {f.failure.reached} codewords reached a decision, {f.failure.decided} "
                f"decided before the failure, status {f.cpl.status}, read errors "
                f"{f.failure.axi_errors}" for f in failed))
        self.check_counters(await dbg.read_counters(), drops, failed)
        self.check_trace(entries, st, drops, failed)
        await self.check_halts(failed)
        await check_err_cause(env, R["ERS_ERR_JOB"], f"after the {self.kind}")

    def check_times(self, entries, job, ref, slack, before_limit):
        """The job failed at the event of the one entry in `ref` (within `slack` cycles): a
        decision traced more than `slack` cycles after it was taken while the slot had failed
        and is discarded; one traced more than `slack` cycles before it, of a codeword below
        `before_limit` (no discard flag from the packer), is decided."""
        if len(ref) != 1:
            self.errs.append(f"job 0x{job.tag:04x}: {len(ref)} entries of its failure event")
            return
        t0 = ref[0].ts
        n = {"after": 0, "before": 0}
        job.late = set()
        for e in entries:
            if e.type != TEV["CW_DECISION"] or (e.queue, e.tag) != (job.queue, job.tag):
                continue
            c = e.w2 & 0xFFFF
            disc = (e.w2, e.w3) == discarded_detail(c)
            d = (e.ts - t0 + (1 << 31)) % (1 << 32) - (1 << 31)
            if d > slack:
                n["after"] += 1
                job.late.add(c)
                if not disc:
                    self.errs.append(f"job 0x{job.tag:04x}: {e.describe()} not discarded, "
                                     f"{d} cycles after the failure ({ref[0].describe()})")
            elif d < -slack and c < before_limit:
                n["before"] += 1
                if disc:
                    self.errs.append(f"job 0x{job.tag:04x}: {e.describe()} discarded, "
                                     f"{-d} cycles before the failure ({ref[0].describe()})")
        self.env.logger.info(f"DISCARD job 0x{job.tag:04x}: decisions {n['before']} traced "
                             f"before the failure event, {n['after']} after it")

    def check_counters(self, got, drops, failed):
        env = self.env
        t_max = env.params["T_MAX"]
        model = CounterModel(t_max)
        for q in self.jobs:
            for x in self.jobs[q]:
                if any(x is f for f in failed):
                    model.add_failed_job(x, x.failure)
                else:
                    model.add_job(x)
        model.add_axi(env.monitor, self.s1[0], self.s2[1])
        names = [n for n in EVENT_COUNTERS + tuple(model.hist_names())
                 if not (n == "HALT_CYCLES" and self.halts)]
        want = model.expected(names)
        for n, v in want.items():
            if got[n] != v:
                self.errs.append(f"{n} = {got[n]}, model {v}")
        if self.halts and not got["HALT_CYCLES"]:
            self.errs.append(f"{len(self.halts)} halts and HALT_CYCLES 0")
        if got["TRACE_DROPS"] != drops:
            self.errs.append(f"TRACE_DROPS {got['TRACE_DROPS']}, TRC_DROPS {drops}")
        self.errs += check_counter_identities(got, t_max)
        lo_c, hi_c = self.s2[0] - self.s1[1], self.s2[1] - self.s1[0]
        if not lo_c <= got["CYCLES"] <= hi_c:
            self.errs.append(f"CYCLES = {got['CYCLES']}, expected {lo_c}..{hi_c}")
        env.logger.info(f"DISCARD counters: {dict((n, got[n]) for n in want)}")

    def check_trace(self, entries, st, drops, failed):
        env = self.env
        events = []
        for q, lst in self.jobs.items():
            sq = env.drv.queues[q].sq_size
            for x in lst:
                events += job_trace_events(x, sq, self.types,
                                           failed=getattr(x, "failure", None))
        if self.kind == "abort" and (self.types is None or TEV["ABORT"] in self.types):
            events.append(TraceEvent(TEV["ABORT"], 0, 0))
        pairs, extra, missing = match_trace(entries, events)
        errs = self.errs
        for en in extra[:8]:
            errs.append(f"trace entry without a model event: {en.describe()}")
        must = [m for m in missing
                if m.job is None or any(m.job is f for f in failed)
                or m.type == TEV["AXI_ERROR"]]
        for m in must[:8]:
            errs.append(f"event of the failed jobs or the failure not traced: {m.describe()}")
        if not st["stopped"] and len(missing) != drops:
            errs.append(f"{len(missing)} events not traced, TRC_DROPS {drops} (trace not "
                        f"stopped): first {[m.describe() for m in missing[:4]]}")
        if not st["stopped"] and (st["ptr"], st["wrapped"]) != (len(entries), 0):
            errs.append(f"TRC_STATUS {st} with {len(entries)} entries read")
        errs += check_trace_order(pairs, PKGC["N_JOBS"])
        errs += check_trace_times(pairs, env.monitor, self.off, env.drv.queues, self.jobs,
                                  lambda x: x.prof.cw_bytes, after=self.start)
        if self.kind == "abort":
            lo, hi = self.off
            for en, ev in pairs:
                if ev.type == TEV["ABORT"] and not (
                        en.ts + lo - 2 <= self.abort_write[1] and
                        en.ts + hi + 2 >= self.abort_write[0]):
                    errs.append(f"{en.describe()}: not within the abort write's cycles "
                                f"{self.abort_write} (offset {self.off})")
        env.logger.info(f"DISCARD trace: {len(entries)} entries, {len(pairs)} matched, "
                        f"{len(events)} events predicted, {len(missing)} not traced, {drops} "
                        f"dropped, status {st}")

    async def check_halts(self, failed):
        """Every halt on an uncorrectable codeword decided before any failure; ARM still set
        at the end (re-armed after each halt), no halt in effect."""
        dbg = self.dbg
        jobs = {(x.queue, x.tag): x for q in self.jobs for x in self.jobs[q]}
        for h in self.halts:
            x = jobs.get((h["queue"], h["tag"]))
            split = getattr(x, "failure", None) if x is not None else None
            limit = split.decided if split is not None else (x.desc.count if x else 0)
            if x is None or not h["cw"] < limit or h["cw"] in getattr(x, "late", ()):
                self.errs.append(f"halt on {h}: not a codeword decided before its job's "
                                 f"failure (a discarded codeword never halts)")
                continue
            rec = x.records[h["cw"]]
            if not rec.uncorrectable or h["ok"] or h["reason"] != rec.reason:
                self.errs.append(f"halt on {h}: the model's record is {rec}")
        hs = await dbg.halt_status()
        ctrl = await dbg.rd(M["R_HALT_CTRL"])
        if hs["halted"] or not ctrl >> M["HALT_ARM_BIT"] & 1 or \
                hs["snap_valid"] != int(bool(self.halts)):
            self.errs.append(f"at the end: HALT_STATUS {hs}, HALT_CTRL 0x{ctrl:x} after "
                             f"{len(self.halts)} halts (ARM set, no halt in effect expected)")
        await dbg.wr(M["R_HALT_CTRL"], 0)
        self.env.logger.info(f"DISCARD halts: {self.halts}")
