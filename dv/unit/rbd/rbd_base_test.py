"""Base test of the ers_rbd bench: sources on the position lists (plist), the plain syndromes
with the erasure count (syn) and the erasure unit's output (in), sinks on the solver-bank
stream (kes), the errata rows (errata) and the decisions (dec), a monitor of the job failures
(jobfail), in-order scoreboards and cycle bookkeeping.

Jobs: a rebuild job sends its list (one or more plist transfers, the last with last) before its
first codeword is offered on syn and in; a codeword's in transfer is offered only after its
syn transfer (the erasure unit's output follows the syndromes); a job's list is offered only
once the job before it has at most LOOKAHEAD codewords left to offer (the packer takes a list
after the previous job's codewords, which are then still on their way through the syndrome and
erasure units) and once the previous job of the same slot has all its outputs (a slot is reused
after retire). Decode jobs (ctx.rebuild = 0) send no list.

Checks (from the specification, "Rebuild path", and the interface headers):
  - kes: every in transfer gives exactly one kes transfer, in order; a rebuilt codeword a skip
    token (skip = 1, the same ctx; the rest of the payload is not specified), every other one
    (not rebuild, bad list, ctx.discard, spare errata syndromes not all zero) its in payload
    unchanged;
  - errata: the rows of each rebuilt codeword in codeword order, ascending, exactly the rows
    that hold a listed or punctured position (e = 0: one row 0), last on the final one, the
    codeword's ctx, values the true errata (received XOR transmitted) at the listed positions,
    zero at every other lane; values at punctured positions are ignored;
  - dec: one decision per rebuilt codeword in codeword order: ok = 1, reason UNC_NONE,
    n_err = 0, n_era = e, rbd = 1, unchecked = (e = n-k), the codeword's ctx;
  - jobfail: exactly one pulse (one cycle) per job with a bad list, status CPL_BAD_LIST and the
    job's slot, before the first kes transfer of any of its codewords; none for a good list;
  - every output from a register; valid/ready protocol of the five interfaces (ers_chk_vr).
Cover counts (rebuilt, fallback, e = n-k, e = 0, the bad-list kinds, discard, pass-through)
are taken on matched outputs; each test names the ones it must reach.
"""

import json
from collections import Counter
from dataclasses import dataclass, field

from pyuvm import uvm_component

from model.rs_model import ROOT, SYM_W, Profile, pack_list, unpack_list
from rbd_ref import (CPL_BAD_LIST, UNC_NONE, ctx_text, ctx_width, expected_rows, list_verdict,
                     make_case, pack_ctx, rows_sent_count, split_list)
from unit.lib.ordered_scoreboard import OrderedScoreboard
from unit.lib.prof_table import ProfTable
from unit.lib.unit_test_base import UnitTestBase
from unit.lib.vr_sink import VrSink
from unit.lib.vr_source import VrSource

LOOKAHEAD = 2
JOB_SLOTS = 4


def rbd_profile_sets(config):
    """Profile tables of a configuration; wide has the enterprise T_MAX and N_PROFILES, and so
    the enterprise tables (the specification's codes at twice the symbols a beat)."""
    data = json.loads((ROOT / "dv" / "tests" / "cases" / "unit_rbd_profiles.json").read_text())
    table = "enterprise" if config == "wide" else config
    return {key: [Profile(**row) if row else None for row in rows]
            for key, rows in data[table].items()}


@dataclass(frozen=True)
class RbdParams:
    p: int
    t_max: int
    n_profiles: int
    nl: int
    ctx_w: int

    @property
    def config(self):
        return {16: "enterprise", 32: "wide"}.get(self.p, "boot")


@dataclass
class Job:
    idx: int
    slot: int
    prof_idx: int
    prof: object
    rebuild: bool
    entries: list
    kind: object = None  # bad-list kind, None for a good list
    erased: set = field(default_factory=set)
    prev_same_slot: object = None
    prev_job: object = None
    in_left: int = 0  # codewords not yet transferred on in
    out_left: int = 0  # expected outputs not yet seen (kes, rows, decisions)
    list_started: bool = False
    list_done: object = None  # cycle of the last plist transfer
    fails: list = field(default_factory=list)  # jobfail pulse cycles
    cws: list = field(default_factory=list)

    @property
    def e(self):
        return len(self.erased)

    def drained(self):
        return self.in_left == 0 and self.out_left == 0 and (
            self.kind is None or self.fails or not self.rebuild)


@dataclass
class Cw:
    job: Job
    ctx: int
    case: object
    payload: dict
    rebuilt: bool
    outcome: str  # rebuilt, fallback, bad_list, discard, pass
    not_before: int = 0
    h_in: object = None
    h_syn: object = None
    syn_payload: dict = field(default_factory=dict)
    kes_fv: object = None
    kes_cycle: object = None
    row_fv: list = field(default_factory=list)
    row_cycles: list = field(default_factory=list)
    dec_fv: object = None


class JobfailMon:
    """Samples jobfail each cycle (no handshake: every cycle with valid is one pulse)."""

    def __init__(self, engine, cb):
        dut = engine.dut
        self.engine = engine
        self.h_valid = dut.jobfail_valid
        self.h_slot = dut.jobfail_slot
        self.h_status = dut.jobfail_status
        self.cb = cb
        engine.add_agent(self)

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.engine.in_reset or not int(self.h_valid.value):
            return
        self.cb(cycle, int(self.h_slot.value), int(self.h_status.value))


class JobfailBoard(uvm_component):
    """Expected job failures: a pending entry per job with a bad list until its pulse."""

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.errors = []
        self.waiting = []
        self.matched = 0

    def error(self, text):
        if len(self.errors) < 8:
            self.logger.error(text)
        self.errors.append(text)

    def pending(self):
        return len(self.waiting)

    def flush(self):
        self.waiting.clear()

    def final_errors(self):
        out = list(self.errors)
        if self.waiting:
            job = self.waiting[0]
            out.append(f"{self.get_name()}: {len(self.waiting)} job failures missing, first: "
                       f"job {job.idx} slot {job.slot} {job.prof.name} list {job.entries} "
                       f"({job.kind})")
        return out


class RbdBaseTest(UnitTestBase):
    in_stall = 0.3
    plist_stall = 0.3
    kes_ready = 0.7
    errata_ready = 0.7
    dec_ready = 0.7
    covers = ()  # cover counts this test must reach

    def read_params(self):
        d = self.dut
        return RbdParams(p=int(d.par_p.value), t_max=int(d.par_t_max.value),
                         n_profiles=int(d.par_n_profiles.value), nl=int(d.par_nl.value),
                         ctx_w=int(d.par_ctx_w.value))

    def build_env(self):
        eng = self.engine
        if self.params.ctx_w != ctx_width():
            eng.error(f"cw_ctx_t is {self.params.ctx_w} bits in the design, {ctx_width()} in "
                      f"the bench's reading of ers_pkg.sv")
        self.prof = ProfTable(eng, self.params)
        self.plist = VrSource(eng, "plist", "plist_valid", "plist_ready",
                              {"slot": "plist_slot", "prof": "plist_prof", "pos": "plist_pos",
                               "en": "plist_en", "last": "plist_last"}, stall=self.plist_stall)
        self.plist.gate = self._plist_gate
        self.syn = VrSource(eng, "syn", "syn_valid", "syn_ready",
                            {"synd": "syn_synd", "n_era": "syn_n_era", "ctx": "syn_ctx"},
                            stall=self.in_stall)
        self.syn.gate = self._syn_gate
        self.src = VrSource(eng, "in", "in_valid", "in_ready",
                            {"tsyn": "in_tsyn", "gamma": "in_gamma", "n_era": "in_n_era",
                             "overflow": "in_overflow", "skip": "in_skip", "ctx": "in_ctx"},
                            stall=self.in_stall)
        self.src.gate = self._in_gate
        self.kes = VrSink(eng, "kes", "kes_valid", "kes_ready",
                          {"tsyn": "kes_tsyn", "gamma": "kes_gamma", "n_era": "kes_n_era",
                           "overflow": "kes_overflow", "skip": "kes_skip", "ctx": "kes_ctx"},
                          ready_prob=self.kes_ready)
        self.errata = VrSink(eng, "errata", "errata_valid", "errata_ready",
                             {"row": "errata_row", "val": "errata_val", "last": "errata_last",
                              "ctx": "errata_ctx"}, ready_prob=self.errata_ready)
        self.dec = VrSink(eng, "dec", "dec_valid", "dec_ready",
                          {"ok": "dec_ok", "reason": "dec_reason", "n_err": "dec_n_err",
                           "n_era": "dec_n_era", "rbd": "dec_rbd", "unchecked": "dec_unchecked",
                           "ctx": "dec_ctx"}, ready_prob=self.dec_ready)
        self.jobfail_mon = JobfailMon(eng, self._on_jobfail)
        self.kes_sb = OrderedScoreboard("kes_sb", self)
        self.errata_sb = OrderedScoreboard("errata_sb", self)
        self.dec_sb = OrderedScoreboard("dec_sb", self)
        self.fail_sb = JobfailBoard("jobfail_sb", self)
        self.scoreboards += [self.kes_sb, self.errata_sb, self.dec_sb, self.fail_sb]
        self.kes.on_recv.append(self.kes_sb.receive)
        self.errata.on_recv.append(self.errata_sb.receive)
        self.dec.on_recv.append(self.dec_sb.receive)
        self.plist.on_fire.append(self._on_plist)
        self.src.on_fire.append(self._on_in)
        self.syn.on_fire.append(self._on_syn)
        eng.watch_registered("plist_ready", "syn_ready", "in_ready", "kes_valid", "errata_valid",
                             "dec_valid", "jobfail_valid")
        self.cover = Counter()
        self.reset_state()

    # ------------------------------------------------------------ state
    def reset_state(self):
        self.jobs = []
        self.last_job = None
        self.last_on_slot = {}
        self.job_count = 0
        self.buf_count = 0
        self.cws = []

    def flush_all(self):
        """Before a reset: drop every expectation and every job (their lists are lost)."""
        self.plist.flush()
        self.syn.flush()
        self.src.flush()
        for sb in (self.kes_sb, self.errata_sb, self.dec_sb, self.fail_sb):
            sb.flush()
        self.reset_state()

    def load_table(self, rows):
        self.rows = rows
        self.prof.load(rows)

    # ------------------------------------------------------------ gates and monitors
    def _plist_gate(self, item):
        job = item["_job"]
        if job.list_started:
            return True
        if self.engine.cycle < item.get("_not_before", 0):
            return False
        if job.prev_same_slot is not None and not job.prev_same_slot.drained():
            return False
        return job.prev_job is None or job.prev_job.in_left <= LOOKAHEAD

    def _syn_gate(self, item):
        cw = item["_cw"]
        job = cw.job
        if self.engine.cycle < cw.not_before:
            return False
        if job.rebuild:
            return job.list_done is not None and self.engine.cycle > job.list_done
        return job.prev_same_slot is None or job.prev_same_slot.drained()

    def _in_gate(self, item):
        cw = item["_cw"]
        return cw.h_syn is not None and self._syn_gate(item)

    def _on_syn(self, cycle, item):
        item["_cw"].h_syn = cycle

    def _on_plist(self, cycle, item):
        job = item["_job"]
        job.list_started = True
        if item["last"]:
            job.list_done = cycle

    def _on_in(self, cycle, item):
        cw = item["_cw"]
        cw.h_in = cycle
        cw.job.in_left -= 1

    def _on_jobfail(self, cycle, slot, status):
        cands = [j for j in self.jobs if j.slot == slot and j.rebuild and j.list_started]
        if not cands:
            self.fail_sb.error(f"jobfail: pulse for slot {slot} at cycle {cycle} with no "
                               f"rebuild job's list on that slot")
            return
        job = cands[-1]
        desc = f"job {job.idx} slot {slot} {job.prof.name} list {job.entries}"
        if job.kind is None:
            self.fail_sb.error(f"jobfail: pulse at cycle {cycle} for {desc}, a good list")
            return
        job.fails.append(cycle)
        if status != CPL_BAD_LIST:
            self.fail_sb.error(f"jobfail: {desc} ({job.kind}): status {status}, expected "
                               f"CPL_BAD_LIST ({CPL_BAD_LIST})")
        if len(job.fails) > 1:
            self.fail_sb.error(f"jobfail: {desc} ({job.kind}): pulse {len(job.fails)} at "
                               f"cycle {cycle}, expected one (earlier {job.fails[:-1]})")
            return
        if job in self.fail_sb.waiting:
            self.fail_sb.waiting.remove(job)
        self.fail_sb.matched += 1
        self.cover["bad_" + job.kind] += 1

    # ------------------------------------------------------------ stimulus
    def new_job(self, prof_idx, entries=None, rebuild=True, slot=None, aligned=None,
                not_before=0):
        """A job of profile prof_idx: a rebuild job with the raw list entries (its plist
        transfers queued now), or a decode job (rebuild False)."""
        prof = self.rows[prof_idx]
        if slot is None:
            slot = self.rng.randrange(JOB_SLOTS)
        entries = list(entries or [])
        job = Job(idx=self.job_count, slot=slot, prof_idx=prof_idx, prof=prof, rebuild=rebuild,
                  entries=entries, prev_same_slot=self.last_on_slot.get(slot),
                  prev_job=self.last_job)
        self.job_count += 1
        if rebuild:
            job.kind, job.erased = list_verdict(prof, entries)
            if job.e > prof.nk:
                raise ValueError("list longer than n-k (a dispatch check)")
            for pos, en, last in split_list(entries, self.params.nl, self.rng, aligned):
                self.plist.put({"slot": slot, "prof": prof_idx,
                                "pos": pack_list(pos, 16), "en": en, "last": last,
                                "_job": job, "_not_before": not_before})
            if job.kind is not None:
                self.fail_sb.waiting.append(job)
        self.jobs.append(job)
        self.last_job = job
        self.last_on_slot[slot] = job
        return job

    def random_payload(self, prof):
        """ers_kes_if payload of a decode-path codeword that the rebuild unit only passes."""
        rng = self.rng
        t2 = 2 * self.params.t_max
        size = 1 << prof.m
        ovf = 1 if rng.random() < 0.1 else 0
        e = rng.randrange(prof.nk + 1)
        tsyn = [rng.randrange(size) for _ in range(prof.nk)] + [0] * (t2 - prof.nk)
        gamma = [1] + [rng.randrange(size) for _ in range(e)]
        gamma += [0] * (t2 + 1 - len(gamma))
        return {"tsyn": pack_list(tsyn, SYM_W), "gamma": pack_list(gamma, SYM_W),
                "n_era": e, "overflow": ovf, "skip": 0}

    def random_syn(self, prof, n_era):
        """ers_synd_if payload of a decode-path codeword that the rebuild unit only drops."""
        t2 = 2 * self.params.t_max
        synd = [self.rng.randrange(1 << prof.m) for _ in range(prof.nk)] + [0] * (t2 - prof.nk)
        return {"synd": pack_list(synd, SYM_W), "n_era": n_era}

    def case_syn(self, case):
        t2 = 2 * self.params.t_max
        synd = list(case.synd) + [0] * (t2 - case.prof.nk)
        return {"synd": pack_list(synd, SYM_W), "n_era": case.e}

    def case_payload(self, case):
        t2 = 2 * self.params.t_max
        tsyn = list(case.tsyn) + [0] * (t2 - case.prof.nk)
        gamma = list(case.gamma) + [0] * (t2 + 1 - len(case.gamma))
        return {"tsyn": pack_list(tsyn, SYM_W), "gamma": pack_list(gamma, SYM_W),
                "n_era": case.e, "overflow": 0, "skip": 0}

    def add_cw(self, job, n_err=0, discard=0, last_cw=0, not_before=0, case=None):
        """One codeword of job, queued on in, with its expectations."""
        prof = job.prof
        self.buf_count += 1
        ctx = pack_ctx(slot=job.slot, cw_idx=len(job.cws) & 0xFFFF, prof=job.prof_idx,
                       discard=discard, last_cw=last_cw, rebuild=int(job.rebuild),
                       buf_slot=self.buf_count % 8)
        if job.rebuild:
            if case is None:
                case = make_case(prof, self.rng, job.erased, n_err)
            payload = self.case_payload(case)
            syn_payload = self.case_syn(case)
            if job.kind is not None:
                outcome = "bad_list"
            elif discard:
                outcome = "discard"
            elif case.rebuilt:
                outcome = "rebuilt"
            else:
                outcome = "fallback"
        else:
            payload = self.random_payload(prof)
            syn_payload = self.random_syn(prof, payload["n_era"])
            outcome = "pass"
        cw = Cw(job=job, ctx=ctx, case=case, payload=payload, rebuilt=outcome == "rebuilt",
                outcome=outcome, not_before=not_before, syn_payload=syn_payload)
        job.cws.append(cw)
        job.in_left += 1
        self.cws.append(cw)
        self.syn.put(dict(syn_payload, ctx=ctx, _cw=cw))
        self.src.put(dict(payload, ctx=ctx, _cw=cw))
        self._expect_kes(cw)
        if cw.rebuilt:
            self._expect_rows(cw)
            self._expect_dec(cw)
        return cw

    def add_job(self, prof_idx, entries=None, specs=(None,), rebuild=True, slot=None,
                aligned=None, not_before=0):
        """A job with one codeword per entry of specs (dicts of add_cw arguments or None)."""
        job = self.new_job(prof_idx, entries, rebuild, slot, aligned, not_before)
        specs = list(specs)
        for k, spec in enumerate(specs):
            self.add_cw(job, last_cw=int(k == len(specs) - 1), **(spec or {}))
        return job

    # ------------------------------------------------------------ expectations
    def _desc(self, cw):
        job = cw.job
        text = f"job {job.idx} {job.prof.name} {ctx_text(cw.ctx)} {cw.outcome}"
        if job.rebuild:
            text += f" e={job.e} list {job.entries[:12]}"
            if cw.case is not None and cw.case.err:
                text += f" errors at {cw.case.err[:8]}"
        return text

    def _expect_kes(self, cw):
        job = cw.job
        job.out_left += 1
        t2 = 2 * self.params.t_max

        def check(act):
            out = []
            cw.kes_fv = act["_first_valid"]
            cw.kes_cycle = act["_cycle"]
            job.out_left -= 1
            if cw.h_in is None:
                out.append("left before its in transfer")
            if act["ctx"] != cw.ctx:
                out.append(f"ctx {ctx_text(act['ctx'])}, expected {ctx_text(cw.ctx)}")
            if job.kind is not None and (not job.fails or job.fails[0] >= act["_cycle"]):
                out.append(f"left (cycle {act['_cycle']}) before the job's jobfail pulse "
                           f"({job.fails[0] if job.fails else 'none yet'})")
            if cw.rebuilt:
                if act["skip"] != 1:
                    out.append("skip 0, expected a skip token (rebuilt)")
            else:
                for f in ("skip", "overflow", "n_era"):
                    if act[f] != cw.payload[f]:
                        out.append(f"{f} {act[f]}, expected {cw.payload[f]} (unchanged)")
                for f, count in (("tsyn", t2), ("gamma", t2 + 1)):
                    if act[f] != cw.payload[f]:
                        got = unpack_list(act[f], SYM_W, count)
                        exp = unpack_list(cw.payload[f], SYM_W, count)
                        bad = [j for j in range(count) if got[j] != exp[j]]
                        out.append(f"{f}[{bad[0]}] {got[bad[0]]:#x}, expected {exp[bad[0]]:#x} "
                                   f"(unchanged; differ at {bad[:8]})")
            if not out:
                self.cover[cw.outcome] += 1
                if cw.outcome == "rebuilt" and job.e == job.prof.nk:
                    self.cover["e_eq_nk"] += 1
                if cw.outcome == "rebuilt" and job.e == 0:
                    self.cover["e0"] += 1
                if cw.outcome == "fallback" and len(cw.case.err) > 1:
                    self.cover["fallback_multi"] += 1
                if cw.outcome == "rebuilt" and job.prof.punct:
                    self.cover["rebuilt_punct"] += 1
            return out

        self.kes_sb.expect(self._desc(cw) + " [kes]", check)

    def _expect_rows(self, cw):
        p = self.params.p
        rows = expected_rows(cw.case, p)
        job = cw.job
        for k, (row, lanes) in enumerate(rows):
            final = k == len(rows) - 1
            job.out_left += 1

            def check(act, row=row, lanes=lanes, final=final):
                out = []
                job.out_left -= 1
                cw.row_fv.append(act["_first_valid"])
                cw.row_cycles.append(act["_cycle"])
                if act["ctx"] != cw.ctx:
                    out.append(f"ctx {ctx_text(act['ctx'])}, expected {ctx_text(cw.ctx)}")
                if act["row"] != row:
                    out.append(f"row {act['row']}, expected {row} (rows "
                               f"{[r for r, _ in rows]})")
                if act["last"] != int(final):
                    out.append(f"last {act['last']}, expected {int(final)}")
                got = unpack_list(act["val"], SYM_W, p)
                bad = [l for l in range(p) if lanes[l] is not None and got[l] != lanes[l]]
                if bad:
                    l = bad[0]
                    pos = cw.job.prof.n + cw.job.prof.pad(p) - 1 - row * p - l
                    out.append(f"lane {l} (position {pos}) {got[l]:#x}, expected "
                               f"{lanes[l]:#x} (lanes differing {bad[:8]})")
                return out

            self.errata_sb.expect(f"{self._desc(cw)} [row {row}]", check)

    def _expect_dec(self, cw):
        job = cw.job
        job.out_left += 1
        exp = {"ok": 1, "reason": UNC_NONE, "n_err": 0, "n_era": job.e, "rbd": 1,
               "unchecked": int(job.e == job.prof.nk)}

        def check(act):
            job.out_left -= 1
            cw.dec_fv = act["_first_valid"]
            out = [f"{f} {act[f]}, expected {v}" for f, v in exp.items() if act[f] != v]
            if act["ctx"] != cw.ctx:
                out.append(f"ctx {ctx_text(act['ctx'])}, expected {ctx_text(cw.ctx)}")
            return out

        self.dec_sb.expect(self._desc(cw) + " [dec]", check)

    # ------------------------------------------------------------ figures
    def rows_sent(self, job):
        return rows_sent_count(job.prof, self.params.p, job.erased)

    def outcome_figure(self, label):
        kinds = ", ".join(f"{k} {v}" for k, v in sorted(self.cover.items()))
        self.figure(f"rbd P={self.params.p} {label}: {kinds}")

    def check_phase(self):
        for name in self.covers:
            if self.cover[name] == 0:
                self.engine.error(f"cover point {name} not reached "
                                  f"(counts {dict(self.cover)})")
        super().check_phase()
