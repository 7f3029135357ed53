"""Transaction-level model of the debug and performance monitor and of the interrupt
coalescing, written from the specification (the monitor unit's chapter, the register map and
the queue manager's chapter on completion events).

The model is fed, never the design's state: the jobs the test submits (with the top model's
per-codeword decisions, dv/model/top_model.py), the handshakes the AXI monitor saw on the
manager port, and the cycles at which the test issued its register writes. From them it
predicts:
  * every event counter: codewords by opcode, the corrected-symbol histogram (one bin per
    count 0..T_MAX, one for uncorrectable codewords), erasures used, uncorrectables by reason,
    rebuilt, fallen-back and unchecked decisions of rebuild jobs (the status record's flags),
    AXI read and write beats and error responses;
  * the sum over snapshot-and-clear periods (every event counts in exactly one period);
  * the trace: the entries of every job in the orders the specification fixes;
  * the codewords of a failed or aborted job (the architecture chapter, "Codewords of a failed
    job"): the codewords decided before the failure count and are traced as decoded, every
    later one that reached a decision counts in CW_DISCARDED only and is traced as discarded
    (reason UNC_DISCARDED, no counts); how many reached a decision follows from the copy-0
    bytes the AXI port delivered, where the split lies from the trace (FailedSplit);
  * completion-interrupt coalescing: the cycle of every interrupt event of a queue from the
    cycles at which its completion entries landed.
"""

from collections import Counter
from dataclasses import dataclass, field

from model.top_model import GF_POLY as PKGC_POLY
from model.top_model import (CPL_OK, OP_COMBINE, OP_DECODE, OP_ENCODE, PKGC, REG_PKG,
                             UNC_DEGREE_FAIL, UNC_DISCARDED, UNC_ERASURE_OVF, UNC_ROOT_COUNT,
                             read_sv_constants, roundup16)

REGC = read_sv_constants(REG_PKG)


# ------------------------------------------------------------------------------------------
# counters
# ------------------------------------------------------------------------------------------
EVENT_COUNTERS = ("CW_DECODED", "CW_ENCODED", "CW_DISCARDED", "SYM_CORRECTED", "ERASURES",
                  "UNC_ERASURE_OVF", "UNC_DEGREE_FAIL", "UNC_ROOT_COUNT", "CW_INJECTED",
                  "RD_BEATS", "WR_BEATS", "RD_ERR", "WR_ERR", "HALT_CYCLES", "CW_REBUILT",
                  "CW_FALLBACK", "CW_UNCHECKED")
UNC_COUNTER = {UNC_ERASURE_OVF: "UNC_ERASURE_OVF", UNC_DEGREE_FAIL: "UNC_DEGREE_FAIL",
               UNC_ROOT_COUNT: "UNC_ROOT_COUNT"}
REBUILD_FLAGS = ("rebuilt", "fallback", "unchecked")  # status record byte 4 bits 4, 5, 6
REBUILD_COUNTER = {"rebuilt": "CW_REBUILT", "fallback": "CW_FALLBACK",
                   "unchecked": "CW_UNCHECKED"}
# Rebuild decisions (the architecture chapter, "Rebuild path"): rebuilt, fallen back to the
# errors-and-erasures path, rebuilt with e = n-k; indices 25, 26 and 27 of the snapshot area.
REBUILD_COUNTERS = ("CW_REBUILT", "CW_FALLBACK", "CW_UNCHECKED")
REBUILD_COUNTER_INDEX = {"CW_REBUILT": 25, "CW_FALLBACK": 26, "CW_UNCHECKED": 27}
STALL_COUNTERS = ("STALL_PACK", "STALL_SYN", "STALL_ERA", "STALL_KES", "STALL_CSEE",
                  "STALL_CBUF", "STALL_WRITE", "STALL_ENC")


def record_flags(rec):
    """(rebuilt, fallback, unchecked) of a status record: the record's named flags when it has
    them, else bits 36, 37 and 38 of the record (the lowest bits of its field above the
    reason)."""
    if all(hasattr(rec, f) for f in REBUILD_FLAGS):
        return tuple(int(getattr(rec, f)) for f in REBUILD_FLAGS)
    rest = getattr(rec, "reserved", 0)
    return tuple(rest >> b & 1 for b in range(3))


class CounterModel:
    """Expected totals of the event counters over a run, from the jobs that ran (with the top
    model's decisions) and the AXI monitor's handshakes. A decision counts once: in
    CW_DECODED, in HIST[n_err] when correctable (with n_err in SYM_CORRECTED and n_era in
    ERASURES) or in HIST_UNC and the counter of its reason when uncorrectable, and in
    CW_REBUILT, CW_FALLBACK and CW_UNCHECKED as its record's flags say (a rebuilt decision is
    a correctable one with n_err 0); encode codewords count in CW_ENCODED. A decision of a
    discarded codeword (a failed or aborted job's, taken after the failure) counts in
    CW_DISCARDED and nowhere else."""

    def __init__(self, t_max):
        self.t_max = t_max
        self.totals = Counter()
        self.jobs = []

    def hist_names(self):
        return [f"HIST{b}" for b in range(self.t_max + 1)] + ["HIST_UNC"]

    def add_job(self, job):
        """A job whose codewords all passed the pipeline (checks passed, no AXI error)."""
        self.jobs.append(job)
        if job.status != CPL_OK:
            return
        if job.desc.opcode == OP_ENCODE:
            self.totals["CW_ENCODED"] += job.desc.count
            return
        for rec in job.records:
            self.add_decision(rec)

    def add_failed_job(self, job, split):
        """A decode or combine-and-decode job ended by an AXI error or an abort, whose
        codewords went as `split` (FailedSplit) says: the decisions of codewords
        0..decided-1 count as decoded with the model's records, those of decided..reached-1
        in CW_DISCARDED only. (For a failed encode job the ports do not show which codewords
        left the encoder before the failure, so it is not modelled here.)"""
        if job.desc.opcode == OP_ENCODE:
            raise ValueError("the codewords of a failed encode job are not split by the ports")
        self.jobs.append(job)
        for rec in job.records[:split.decided]:
            self.add_decision(rec)
        self.totals["CW_DISCARDED"] += split.reached - split.decided

    def add_decision(self, rec):
        """One decision as its status record carries it."""
        t = self.totals
        t["CW_DECODED"] += 1
        for name, flag in zip(REBUILD_FLAGS, record_flags(rec)):
            t[REBUILD_COUNTER[name]] += flag
        if rec.uncorrectable:
            t["HIST_UNC"] += 1
            t[UNC_COUNTER[rec.reason]] += 1
        else:
            if rec.n_errors > self.t_max:
                raise ValueError(f"correctable decision with {rec.n_errors} errors > T_MAX")
            t[f"HIST{rec.n_errors}"] += 1
            t["SYM_CORRECTED"] += rec.n_errors
            t["ERASURES"] += rec.n_erasures

    def add_axi(self, monitor, after=0, before=None):
        """Beats and error responses the manager port handshook in [after, before)."""
        def inside(b):
            return b.cycle >= after and (before is None or b.cycle < before)
        t = self.totals
        t["RD_BEATS"] += sum(1 for b in monitor.r if inside(b))
        t["WR_BEATS"] += sum(1 for b in monitor.w if inside(b))
        t["RD_ERR"] += sum(1 for b in monitor.r if inside(b) and b.resp >= 2)
        t["WR_ERR"] += sum(1 for b in monitor.b if inside(b) and b.resp >= 2)

    def expected(self, names):
        return {n: self.totals.get(n, 0) for n in names}


def check_counter_identities(vals, t_max):
    """The identities of the monitor chapter that hold in every period: CW_DECODED =
    sum(HIST) + HIST_UNC, HIST_UNC = the sum of the three UNC_* counters, every stall count
    at most the period's cycles. Returns a list of violations."""
    errs = []
    hist = sum(vals[f"HIST{b}"] for b in range(t_max + 1))
    if "CW_DECODED" in vals and vals["CW_DECODED"] != hist + vals["HIST_UNC"]:
        errs.append(f"CW_DECODED {vals['CW_DECODED']} != sum(HIST) {hist} + HIST_UNC "
                    f"{vals['HIST_UNC']}")
    unc = sum(vals.get(n, 0) for n in UNC_COUNTER.values())
    if all(n in vals for n in UNC_COUNTER.values()) and vals["HIST_UNC"] != unc:
        errs.append(f"HIST_UNC {vals['HIST_UNC']} != sum of UNC_* {unc}")
    if "CYCLES" in vals:
        for n in STALL_COUNTERS + ("HALT_CYCLES",):
            if n in vals and vals[n] > vals["CYCLES"]:
                errs.append(f"{n} {vals[n]} > CYCLES {vals['CYCLES']}")
    return errs


# ------------------------------------------------------------------------------------------
# trace
# ------------------------------------------------------------------------------------------
TEV = {name[4:]: v for name, v in REGC.items() if name.startswith("TEV_")}
TEV_NAME = {v: k for k, v in TEV.items()}


@dataclass
class TraceEntry:
    """One trace entry (four words) as the debug window returns it."""
    ts: int
    type: int
    queue: int
    slot: int
    tag: int
    w2: int
    w3: int
    index: int = -1  # RAM index it was read from
    w1_rest: int = 0  # word 1 bits outside the named fields (must be zero)

    @classmethod
    def unpack(cls, words, index=-1):
        w1 = words[1]
        named = 0xF | (0x7 << 4) | (0x3 << 8) | (0xFFFF << 16)
        return cls(ts=words[0], type=w1 & 0xF, queue=(w1 >> 4) & 7, slot=(w1 >> 8) & 3,
                   tag=w1 >> 16, w2=words[2], w3=words[3], index=index,
                   w1_rest=w1 & ~named & 0xFFFFFFFF)

    def key(self):
        """What the model predicts of an entry (slot and timestamp excluded)."""
        return (self.type, self.queue, self.tag, self.w2, self.w3)

    def describe(self):
        return (f"[{self.index}] ts {self.ts} {TEV_NAME.get(self.type, self.type)} q{self.queue} "
                f"slot {self.slot} tag 0x{self.tag:04x} w2 0x{self.w2:08x} w3 0x{self.w3:08x}")


@dataclass
class TraceEvent:
    """An event the model predicts: the entry's content and the job it belongs to."""
    type: int
    queue: int
    tag: int
    w2: int = 0
    w3: int = 0
    job: object = None
    seq: int = 0  # position in the job's own event order
    ordered: bool = True  # False: only between the job's dispatch and completion

    def key(self):
        return (self.type, self.queue, self.tag, self.w2, self.w3)

    def describe(self):
        return (f"{TEV_NAME.get(self.type, self.type)} q{self.queue} tag 0x{self.tag:04x} "
                f"w2 0x{self.w2:08x} w3 0x{self.w3:08x}")


def decision_detail(rec):
    """Words 2 and 3 of the CW_DECISION entry of a codeword decided as its record says: word 3
    bit 0 uncorrectable, 3:1 reason, 6:4 the record's flags rebuilt, fallback, unchecked."""
    rebuilt, fallback, unchecked = record_flags(rec)
    return (rec.cw_idx | rec.n_errors << 16 | rec.n_erasures << 24,
            rec.uncorrectable | rec.reason << 1 | rebuilt << 4 | fallback << 5 |
            unchecked << 6)


def discarded_detail(c):
    """Words 2 and 3 of the CW_DECISION entry of discarded codeword c: uncorrectable, reason
    UNC_DISCARDED, n_err = n_era = 0, no rebuild flag."""
    return c, 1 | UNC_DISCARDED << 1


@dataclass
class FailedSplit:
    """How the codewords of a job that an AXI error or an abort ended went through the
    decoder (the architecture chapter, "Codewords of a failed job"): codewords 0..decided-1
    were decided before the failure (decoded, as the model decides them), decided..reached-1
    reached a decision after it or carried ``discard`` (discarded), the others never entered
    the pipeline. `status` is the completion status; `traffic` is False for a job that the
    abort ended at its dispatch (no commands, no codeword); `axi_errors` the (worst response,
    stream) of each read command of the job that an AXI R beat answered with SLVERR or DECERR
    (the AXI_ERROR trace event; a command cut short by the failure is closed by a dummy entry
    inside the read engine, which is no AXI response and gives no such event)."""
    status: int
    decided: int = 0
    reached: int = 0
    traffic: bool = True
    axi_errors: list = field(default_factory=list)
    delivered: int = 0  # copy-0 bytes of the job the AXI port delivered


def codewords_reached(delivered, count, cw_bytes):
    """Codewords of a failed decode job that reach a decision, from the bytes of its copy-0
    command that the AXI port delivered (the bursts issued before the failure deliver all
    their beats, none is issued after it): every codeword of the job when the whole command
    was delivered; otherwise the command was cut and the symbol packer completes the codeword
    in progress with dummy beats, or sends one whole dummy codeword when the cut falls on a
    codeword boundary (the read combiner's chapter, "Errors"), and the job ends there: codewords
    0..floor(delivered / cw_bytes)."""
    if delivered >= count * cw_bytes:
        return count
    return delivered // cw_bytes + 1


def copy0_delivered(monitor, job, after=0):
    """(bytes of the job's copy-0 source delivered from its start, worst RRESP among them, list
    of problems): the R beats of stream RS_COPY0 from cycle `after` that cover the job's
    source; they must form a prefix of the source's bus words (bursts are issued in order and
    each delivers all its beats)."""
    nb = monitor.nb
    src = job.desc.src0 % (1 << 40)
    hi = src + job.desc.count * job.prof.cw_bytes
    first = src // nb * nb
    words = {}
    for b in monitor.r:
        lo = b.lo % (1 << 40)
        if b.id == PKGC["RS_COPY0"] and b.cycle >= after and lo < hi and lo + nb > src:
            words.setdefault(lo, []).append(b.resp)
    errs = []
    dup = [hex(w) for w, r in words.items() if len(r) > 1]
    if dup:
        errs.append(f"copy-0 words read twice: {dup[:4]}")
    end = first
    while end in words:
        end += nb
    beyond = sorted(w for w in words if w >= end)
    if beyond:
        errs.append(f"copy-0 reads not a prefix of the source: words from 0x{beyond[0]:x} read, "
                    f"0x{end:x} not")
    worst = max((max(r) for r in words.values()), default=0)
    return max(0, min(hi, end) - src), worst, errs


def job_trace_events(job, sq_size, types=None, failed=None):
    """The events of one job in its own order: descriptor accepted, dispatched, first data read
    (jobs whose checks passed), one decision per codeword (decode and combine-and-decode),
    completion. `types`: the event types recorded (None: all). `failed` (FailedSplit): the job
    was ended by an AXI error or an abort: the decisions of codewords 0..decided-1 are the
    model's, those of decided..reached-1 are discarded; one AXI error event per read command
    that completed with an error response, anywhere between the dispatch and the completion;
    the completion carries the failed status and no counts."""
    d = job.desc
    q = job.queue
    ok = job.status == CPL_OK
    traffic = ok if failed is None else ok and failed.traffic
    out = [TraceEvent(TEV["DESC_ACCEPTED"], q, 0, (job.sq_index + 1) % sq_size)]
    enc = int(d.opcode == OP_ENCODE)
    check = 0 if traffic else (job.status if not ok else failed.status)
    out.append(TraceEvent(TEV["JOB_DISPATCHED"], q, job.tag,
                          (d.count & 0xFFFF) | enc << 16 | (d.prof & 7) << 20 | check << 24))
    if traffic:
        out.append(TraceEvent(TEV["FIRST_READ"], q, job.tag))
        if failed is None:
            for rec in job.records:
                out.append(TraceEvent(TEV["CW_DECISION"], q, job.tag, *decision_detail(rec)))
        else:
            for c in range(failed.reached):
                detail = (decision_detail(job.records[c]) if c < failed.decided else
                          discarded_detail(c))
                out.append(TraceEvent(TEV["CW_DECISION"], q, job.tag, *detail))
            for resp, stream in failed.axi_errors:
                out.append(TraceEvent(TEV["AXI_ERROR"], q, job.tag, resp | stream << 4,
                                      ordered=False))
    if failed is None:
        out.append(TraceEvent(TEV["COMPLETION"], q, job.tag, job.status | job.n_cw << 16,
                              job.n_sym))
    else:
        out.append(TraceEvent(TEV["COMPLETION"], q, job.tag, failed.status))
    for i, ev in enumerate(out):
        ev.job = job
        ev.seq = i
    if types is not None:
        out = [ev for ev in out if ev.type in types]
    return out


def split_from_trace(entries, job, reached):
    """The split of a failed decode job from its CW_DECISION entries (queue and tag of the
    job), given `reached`, the codewords that reached a decision (codewords_reached): each of
    codewords 0..reached-1 has exactly one entry and no other codeword has one; the entries
    that are not discarded are those of codewords 0..m-1, each with the model's decision
    exactly (the record's n_err, n_era, uncorrectable and reason); codewords m..reached-1 are
    traced as discarded. Returns (m, list of violations); m is the length of the leading run of
    decided codewords even when there are violations."""
    dec = TEV["CW_DECISION"]
    mine = [e for e in entries if e.type == dec and e.queue == job.queue and e.tag == job.tag]
    errs = []
    by_cw = {}
    for e in mine:
        by_cw.setdefault(e.w2 & 0xFFFF, []).append(e)
    name = f"job 0x{job.tag:04x}"
    twice = sorted(c for c, lst in by_cw.items() if len(lst) > 1)
    if twice:
        errs.append(f"{name}: codewords {twice[:6]} traced more than once")
    missing = sorted(set(range(reached)) - set(by_cw))
    extra = sorted(set(by_cw) - set(range(reached)))
    if missing:
        errs.append(f"{name}: no decision traced for codewords {missing[:8]} of the {reached} "
                    f"that reached the decoder")
    if extra:
        errs.append(f"{name}: decisions traced for codewords {extra[:8]}, beyond the {reached} "
                    f"that the delivered source bytes allow")
    kinds = []
    for c in range(reached):
        lst = by_cw.get(c)
        if not lst:
            kinds.append(None)
            continue
        e = lst[0]
        if (e.w2, e.w3) == discarded_detail(c):
            kinds.append("discarded")
        elif (e.w2, e.w3) == decision_detail(job.records[c]):
            kinds.append("decided")
        else:
            kinds.append("wrong")
            rec = job.records[c]
            errs.append(f"{name} codeword {c}: {e.describe()} is neither the model's decision "
                        f"(n_err {rec.n_errors}, n_era {rec.n_erasures}, uncorrectable "
                        f"{rec.uncorrectable}, reason {rec.reason}) nor a discarded decision")
    m = 0
    while m < reached and kinds[m] == "decided":
        m += 1
    late = [c for c in range(m, reached) if kinds[c] == "decided"]
    if late:
        errs.append(f"{name}: codewords {late[:6]} traced as decided after discarded codeword "
                    f"{m}: the decided codewords are not a prefix")
    return m, errs


def match_trace(entries, events):
    """Pair every entry with a distinct predicted event of the same content. Returns (pairs,
    entries without an event, events without an entry); pairs are (entry, event)."""
    pool = {}
    for ev in events:
        pool.setdefault(ev.key(), []).append(ev)
    pairs, extra = [], []
    for en in sorted(entries, key=lambda e: (e.ts, e.type)):
        lst = pool.get(en.key())
        if lst:
            pairs.append((en, lst.pop(0)))
        else:
            extra.append(en)
    missing = [ev for lst in pool.values() for ev in lst]
    return pairs, extra, missing


def check_trace_order(pairs, n_jobs_slots):
    """Order rules of the specification on matched entries: within a job the events follow the
    job's own order in (timestamp, type); every entry of a job after its dispatch carries one
    slot (below the job slots); accepted and abort entries carry slot and tag zero; decisions
    of different jobs follow dispatch order (codewords enter the pipeline in dispatch order);
    completions of one queue follow submission order. Returns a list of violations."""
    errs = []
    by_job = {}

    def before(a, b):
        # entry b comes before entry a in the event order (timestamp, type)
        return (b.ts - a.ts) % (1 << 32) >= 1 << 31 or (a.ts == b.ts and a.type > b.type)

    for en, ev in pairs:
        if en.w1_rest:
            errs.append(f"{en.describe()}: word 1 reserved bits 0x{en.w1_rest:08x}")
        if ev.type in (TEV["DESC_ACCEPTED"], TEV["ABORT"]) and en.slot:
            errs.append(f"{en.describe()}: {TEV_NAME[ev.type]} with a slot")
        if ev.job is not None:
            by_job.setdefault(id(ev.job), []).append((en, ev))
    for lst in by_job.values():
        lst.sort(key=lambda p: p[1].seq)
        slots = {en.slot for en, ev in lst if ev.type != TEV["DESC_ACCEPTED"]}
        if len(slots) > 1 or any(s >= n_jobs_slots for s in slots):
            errs.append(f"job tag 0x{lst[0][1].tag:04x}: entries with slots {sorted(slots)}")
        chain = [p for p in lst if p[1].ordered]
        for (a, _), (b, _) in zip(chain, chain[1:]):
            if before(a, b):
                errs.append(f"job tag 0x{lst[0][1].tag:04x}: {b.describe()} before "
                            f"{a.describe()}")
        ends = {ev.type: en for en, ev in chain
                if ev.type in (TEV["JOB_DISPATCHED"], TEV["COMPLETION"])}
        for en, ev in lst:
            if ev.ordered:
                continue
            disp, cpl = ends.get(TEV["JOB_DISPATCHED"]), ends.get(TEV["COMPLETION"])
            if (disp is not None and before(disp, en)) or (cpl is not None and before(en, cpl)):
                errs.append(f"job tag 0x{ev.tag:04x}: {en.describe()} outside the job's "
                            f"dispatch and completion")
    dec = sorted([p for p in pairs
                  if p[1].type == TEV["CW_DECISION"] and p[1].job is not None],
                 key=lambda p: (p[0].ts, p[0].type))
    order = {}
    for en, ev in dec:
        order.setdefault(id(ev.job), len(order))
    seen = [order[id(ev.job)] for en, ev in dec]
    if any(b < a for a, b in zip(seen, seen[1:])):
        errs.append("decisions of different jobs interleave out of job order")
    cpl = sorted([p for p in pairs if p[1].type == TEV["COMPLETION"]],
                 key=lambda p: (p[0].ts, p[0].type))
    per_q = {}
    for en, ev in cpl:
        per_q.setdefault(ev.queue, []).append(ev.job.sq_index_seq)
    for q, seq in per_q.items():
        if seq != sorted(seq):
            errs.append(f"queue {q}: completions out of submission order")
    return errs


# ------------------------------------------------------------------------------------------
# completion-interrupt coalescing
# ------------------------------------------------------------------------------------------
@dataclass
class CoalesceModel:
    """Coalescing of one queue: an interrupt event when max(COUNT, 1) entries that asked for
    an interrupt are pending, or, with fewer, TIMEOUT core cycles after the first pending one
    landed (TIMEOUT 0: at once). An event clears the pending entries."""

    count: int
    timeout: int
    pending: int = 0
    first: int = None
    events: list = field(default_factory=list)

    def set(self, count, timeout, cycle=None):
        """A COAL write: the new thresholds apply to the pending count and timer as they
        stand; a threshold already reached fires at once."""
        self.advance(cycle)
        self.count, self.timeout = count, timeout
        if not self.pending:
            return
        if (self.pending >= max(self.count, 1) or self.timeout == 0
                or (cycle is not None and self.first + self.timeout <= cycle)):
            self._fire(cycle)

    def advance(self, cycle):
        """Time passes up to `cycle`: a pending timeout that expired fires."""
        if cycle is None or not self.pending or self.timeout == 0:
            return
        due = self.first + self.timeout
        if due <= cycle:
            self._fire(due)

    def land(self, cycle, irq=True):
        """A completion entry landed (its write response) at `cycle`."""
        self.advance(cycle)
        if not irq:
            return
        if not self.pending:
            self.first = cycle
        self.pending += 1
        if self.pending >= max(self.count, 1) or self.timeout == 0:
            self._fire(cycle)

    def _fire(self, cycle):
        self.events.append(cycle)
        self.pending = 0
        self.first = None


def completion_landings(monitor, cq_base, cq_bytes):
    """Core cycles of the write responses of the completion-entry bursts written into the ring
    [cq_base, cq_base + cq_bytes), in order. Responses of one ID come in the order of their
    AWs, so the n-th B of the completion channel belongs to its n-th AW."""
    wid = PKGC["WC_CPL"]
    aws = [a for a in monitor.aw if a.id == wid]
    bs = [b for b in monitor.b if b.id == wid]
    lo, hi = cq_base % (1 << 40), (cq_base % (1 << 40)) + cq_bytes
    return [b.cycle for a, b in zip(aws, bs) if lo <= a.addr % (1 << 40) < hi]


OPCODES = {"encode": OP_ENCODE, "decode": OP_DECODE, "combine": OP_COMBINE}


# ------------------------------------------------------------------------------------------
# halt snapshot: what the decoder must hold for a codeword, from galois
# ------------------------------------------------------------------------------------------
@dataclass
class HaltExpect:
    syndromes: list  # S_0..S_{n-k-1}
    modified: list  # errata syndromes T_j: coefficients e..e+n-k-1 of S(x) Gamma(x)
    erasure_locator: list  # Gamma(x) = prod over erasures (1 + X x), coefficients 0..e
    n_erasures: int  # e, punctured positions included
    bm_length: int  # L: length of the shortest LFSR of T_0..T_{n-k-e-1} (None: overflow)
    # The solver's result, None where the specification does not define it (a degree failure
    # or an erasure overflow):
    error_locator: list  # sigma(x), sigma_0 = 1, coefficients 0..deg
    errata_locator: list  # psi(x) = sigma(x) Gamma(x)
    evaluator: list  # classic Omega(x) = S(x) psi(x) mod x^(n-k), coefficients 0..n-k-1
    evaluator_high: list  # the window's Omega_j: coefficient n-k+j of psi(x) S(x), j < n-k
    degree: int  # degree of sigma (the number of errors of a correctable codeword)

    @property
    def defined(self):
        return self.error_locator is not None


def halt_expect(prof, received, era_flags, err_positions=None):
    """The decoder quantities of one codeword computed with galois from the received word
    (transmission order), its erasure flags and the transmission indices of its errors (the
    symbols that differ from the transmitted codeword outside the erasures); punctured parity
    positions are erasures.

    The solver runs on the errata syndromes T_0..T_{N-1}, N = n-k-e (the Forney syndromes: the
    erasures cancel out of them), with its locator seeded with 1. For a correctable codeword
    (2v+e <= n-k, `err_positions` given) the error locator is prod over the error positions
    (not the erasures) of (1 + X x), and galois's Berlekamp-Massey on T_0..T_{N-1} must give
    the same polynomial (checked here). For any other codeword without an erasure overflow, the
    shortest LFSR of T_0..T_{N-1} is unique when its length L satisfies 2L <= N and its
    connection polynomial has degree L (no degree failure); sigma is then that polynomial and
    the evaluator follows from it. Otherwise (degree failure, overflow) sigma, psi, the
    evaluators and the degree are None."""
    from model.top_model import galois  # the hook-safe import of the top model

    field = galois.GF(2 ** prof.m, irreducible_poly=PKGC_POLY[prof.m])
    alpha = field.primitive_element
    if int(alpha) != 2:
        alpha = field(2)
    nk = prof.nk
    n = prof.n
    r = [0] * n
    for s, x in enumerate(received):
        r[n - 1 - s] = x
    rpoly = galois.Poly(field(r[::-1]))  # highest degree first
    synd = [int(rpoly(alpha ** (prof.fcr + j))) for j in range(nk)]
    era = [n - 1 - s for s, f in enumerate(era_flags) if f] + list(range(prof.punct))
    e = len(era)
    one = galois.Poly([1], field=field)

    def locator_of(positions):
        p = one
        for i in positions:
            p = p * galois.Poly([alpha ** i, 1], field=field)  # 1 + alpha^i x
        return p

    def coeffs(p, length=None):
        c = [int(x) for x in p.coeffs[::-1]]  # lowest degree first
        if length is not None:
            c = (c + [0] * length)[:length]
        return c

    spoly = galois.Poly(field(synd[::-1]), field=field)
    xnk = galois.Poly.Degrees([nk], field=field)
    gamma = locator_of(era)
    modified = coeffs(spoly * gamma, e + nk)[e:]
    out = dict(syndromes=synd, modified=modified, erasure_locator=coeffs(gamma, e + 1),
               n_erasures=e, bm_length=None, error_locator=None, errata_locator=None,
               evaluator=None, evaluator_high=None, degree=None)
    if e > nk:
        return HaltExpect(**out)
    seq = modified[:nk - e]
    if any(seq):
        # galois returns the monic characteristic polynomial x^L C(1/x) (degree L) and the
        # connection polynomial C(x), C(0) = 1, whose degree is below L when c(0) = 0.
        big_l = galois.berlekamp_massey(field(seq)).degree
        conn = galois.berlekamp_massey(field(seq), output="connection")
    else:
        big_l, conn = 0, one
    out["bm_length"] = big_l
    sigma = None
    if err_positions is not None and 2 * len(err_positions) + e <= nk:
        errs = [n - 1 - s for s in err_positions]
        sigma = locator_of(errs)
        if sigma != conn or big_l != len(errs):
            raise ValueError(f"{prof.name()}: Berlekamp-Massey on the errata syndromes gives "
                             f"{conn} (L {big_l}), the error positions {sigma}")
    elif conn.degree == big_l and 2 * big_l + e <= nk:
        sigma = conn
    if sigma is None:
        return HaltExpect(**out)
    psi = sigma * gamma
    out.update(error_locator=coeffs(sigma, sigma.degree + 1),
               errata_locator=coeffs(psi, psi.degree + 1),
               evaluator=coeffs((spoly * psi) % xnk, nk),
               evaluator_high=coeffs(spoly * psi, 2 * nk)[nk:],
               degree=sigma.degree)
    return HaltExpect(**out)


def same_up_to_scale(got, want, gf_mul, gf_inv):
    """got is c * want for one non-zero field constant c (an inversionless solver's locator
    and evaluator carry a common factor); returns c, or None."""
    lead = next((i for i, w in enumerate(want) if w), None)
    if lead is None or lead >= len(got) or not got[lead]:
        return None
    c = gf_mul(got[lead], gf_inv(want[lead]))
    width = max(len(got), len(want))
    g = list(got) + [0] * (width - len(got))
    w = list(want) + [0] * (width - len(want))
    return c if all(gi == gf_mul(c, wi) for gi, wi in zip(g, w)) else None


def same_common_scale(got_sigma, want_sigma, got_omega, want_omega, gf_mul, gf_inv):
    """One non-zero constant c with got_sigma = c * want_sigma and got_omega = c * want_omega,
    coefficient by coefficient (the ratio is the same for every coefficient of both; the
    shorter of got and want is padded with zeros, so a coefficient beyond the expected
    polynomial must read zero). Returns c, or None."""
    ws = max(len(got_sigma), len(want_sigma))
    wo = max(len(got_omega), len(want_omega))

    def pad(v, w):
        return list(v) + [0] * (w - len(v))

    return same_up_to_scale(pad(got_sigma, ws) + pad(got_omega, wo),
                            pad(want_sigma, ws) + pad(want_omega, wo), gf_mul, gf_inv)


def check_halt_snapshot(snap, h, rec, want_ok, n_err, t_max, gf_mul, gf_inv):
    """The halt snapshot as MonitorAccess.halt_snapshot returns it (window blocks SYND, TSYN,
    GAMMA, SIGMA, OMEGA and the decoded HALT_DEC and HALT_ERA) against galois (`h`, from
    halt_expect) and the model's status record `rec` of the codeword, which has `n_err` errors
    (the test's injection) and is correctable when `want_ok`. Syndromes, errata syndromes,
    Gamma and the erasure count exactly; HALT_DEC's decision, counts (correctable) and its FAIL
    and OVERFLOW bits (a degree failure, an erasure overflow); sigma and Omega, where the
    specification defines them, up to one common nonzero factor (the same ratio for every
    coefficient of both; coefficients above the degree read zero), and the error locator
    degree. Returns a list of mismatches."""
    errs = []
    t2 = 2 * t_max
    pad = [0] * (t2 + 1)
    d = snap["dec"]
    if d["ok"] != int(want_ok) or d["reason"] != rec.reason or \
            (want_ok and (d["n_err"], d["n_era"]) != (rec.n_errors, rec.n_erasures)):
        errs.append(f"HALT_DEC {d}, model record {rec}")
    ovf = rec.reason == UNC_ERASURE_OVF
    if (d["overflow"], d["fail"] if not ovf else 0) != \
            (int(ovf), int(rec.reason == UNC_DEGREE_FAIL)):
        errs.append(f"HALT_DEC FAIL {d['fail']} OVERFLOW {d['overflow']} for reason "
                    f"{rec.reason}")
    if snap["SYND"] != (h.syndromes + pad)[:t2]:
        errs.append(f"syndromes {snap['SYND']}, galois {h.syndromes}")
    if snap["TSYN"] != (h.modified + pad)[:t2]:
        errs.append(f"errata syndromes {snap['TSYN']}, galois {h.modified}")
    if snap["GAMMA"] != (h.erasure_locator + pad)[:t2 + 1]:
        errs.append(f"erasure locator {snap['GAMMA']}, galois {h.erasure_locator}")
    if snap["era"]["count"] != h.n_erasures or snap["era"]["overflow"]:
        errs.append(f"HALT_ERA {snap['era']}, {h.n_erasures} erasures")
    # sigma is defined for a correctable codeword and, beyond the radius, when the solver
    # reports no degree failure (halt_expect); the model's decision must agree.
    if h.defined != (want_ok or rec.reason == UNC_ROOT_COUNT) or \
            (want_ok and h.degree != n_err):
        errs.append(f"galois error locator {h.error_locator} against the model's decision "
                    f"{rec} with {n_err} errors")
    if h.defined:
        c = same_common_scale(snap["SIGMA"], h.error_locator, snap["OMEGA"], h.evaluator_high,
                              gf_mul, gf_inv)
        if c is None:
            errs.append(f"error locator {snap['SIGMA']} and evaluator {snap['OMEGA']} are not "
                        f"one multiple of galois sigma {h.error_locator} and evaluator "
                        f"{h.evaluator_high}")
        if d["degree"] != h.degree:
            errs.append(f"error locator degree {d['degree']}, galois {h.degree}")
    return errs


def job_last_b(monitor, job, after=0):
    """Cycle of the last write response of the job's data and status-record bursts (the
    n-th B of a write channel answers its n-th AW), or None when it wrote nothing."""
    lo = job.desc.dst % (1 << 40)
    hi = lo + roundup16(job.desc.count * job.prof.cw_bytes) + 8 * len(job.records)
    last = None
    for wid in (PKGC["WC_DATA"], PKGC["WC_STATUS"]):
        aws = [a for a in monitor.aw if a.id == wid]
        bs = [b for b in monitor.b if b.id == wid]
        for a, b in zip(aws, bs):
            if a.cycle >= after and lo <= a.addr % (1 << 40) < hi:
                last = b.cycle if last is None else max(last, b.cycle)
    return last


def check_trace_times(pairs, monitor, off, sq_models, jobs, cw_bytes_of, after=0, slack=2,
                      reach=96):
    """Timestamps against the AXI handshakes the monitor saw. off = (lo, hi): monitor cycle =
    timestamp + offset. Each event happens after the handshake it follows from and not long
    before the one it causes:
      * descriptor accepted: after the last R beat of the descriptor, within `reach`;
      * first data read (the command to the read engine): the job's first copy-0 AR at or
        after it (the read engine may hold the command while other jobs' reads are
        outstanding, so no upper bound);
      * decision of codeword c: after its last copy-0 R beat, before its first data W beat;
      * completion handed to the write engine: after the write response of the job's last
        data or status-record burst (a job finishes only when all its writes have their B),
        and before its own AW.
    sq_models: queue -> QueueModel; jobs: queue -> its jobs in submission order (the n-th
    completion write into a queue's ring is its n-th job's); cw_bytes_of(job) -> bytes per
    codeword read from copy 0;
    only handshakes from cycle `after` on belong to the traced traffic. Returns a list of
    violations."""
    lo, hi = off
    errs = []
    desc_id = PKGC["RS_DESC"]
    copy0 = PKGC["RS_COPY0"]
    wdata = PKGC["WC_DATA"]
    cpl_aws = {}
    for q, qm in sq_models.items():
        base = qm.cq_base % (1 << 40)
        top = base + qm.cq_size * PKGC["CPL_BYTES"]
        cpl_aws[q] = [a for a in monitor.aw
                      if a.id == PKGC["WC_CPL"] and base <= a.addr % (1 << 40) < top
                      and a.cycle >= after]
    nb = monitor.nb

    def window(en, after, before, what):
        # the event's monitor cycle lies in [ts + lo, ts + hi]
        if after is not None and en.ts + hi + slack < after:
            errs.append(f"{en.describe()}: before {what} at cycle {after} (offset {lo}..{hi})")
        if before is not None and en.ts + lo - slack > before:
            errs.append(f"{en.describe()}: after {what} at cycle {before} (offset {lo}..{hi})")

    for en, ev in sorted(pairs, key=lambda p: (p[0].ts, p[0].type)):
        job = ev.job
        if ev.type == TEV["DESC_ACCEPTED"]:
            qm = sq_models[ev.queue]
            last = qm.desc_addr(job.sq_index) % (1 << 40) + PKGC["DESC_BYTES"] - 1
            beats = [b for b in monitor.r if b.id == desc_id and b.lo <= last < b.hi]
            if not beats:
                errs.append(f"{en.describe()}: no descriptor read seen")
                continue
            b = min(beats, key=lambda b: abs(b.cycle - en.ts - lo))
            window(en, b.cycle, b.cycle + reach, "the descriptor's last R beat")
        elif ev.type == TEV["FIRST_READ"]:
            src = job.desc.src0 % (1 << 40)
            ars = [a for a in monitor.ar if a.id == copy0
                   and a.addr % (1 << 40) // nb * nb <= src
                   < a.addr % (1 << 40) // nb * nb + (a.len + 1) * nb]
            if not ars:
                # A job that failed before its first burst reads nothing.
                if getattr(job, "failure", None) is None:
                    errs.append(f"{en.describe()}: no copy-0 read seen")
                continue
            window(en, None, ars[0].cycle, "the first copy-0 AR")
        elif ev.type == TEV["CW_DECISION"]:
            c = ev.w2 & 0xFFFF
            cwb = cw_bytes_of(job)
            rb = monitor.r_beat_with(job.desc.src0 % (1 << 40) + (c + 1) * cwb - 1, copy0)
            wb = monitor.w_beat_with(job.desc.dst % (1 << 40) + c * job.prof.cw_bytes, wdata)
            window(en, rb.cycle if rb else None, wb.cycle if wb else None,
                   f"codeword {c}'s last R beat / first W beat")
        elif ev.type == TEV["COMPLETION"]:
            i = [id(j) for j in jobs[ev.queue]].index(id(job))
            if i >= len(cpl_aws[ev.queue]):
                errs.append(f"{en.describe()}: no completion write seen")
                continue
            a = cpl_aws[ev.queue][i].cycle
            done = job_last_b(monitor, job, after)
            window(en, done, a, "the job's last write response / the completion entry's AW")
    return errs


# ------------------------------------------------------------------------------------------
# error injection
# ------------------------------------------------------------------------------------------
def inject_codeword(prof, p_lanes, received, flags, lanes, beat, sym, erase):
    """The injection stage's effect on one selected codeword (transmission order): lane l of
    beat b holds position n+z-1-b*P-l, i.e. transmission index b*P+l-z, z = (-n) mod P; pad
    lanes (index < 0), punctured positions (index >= n-p) and beats past the codeword inject
    nothing; a mask with no bit in the profile's field and no erase changes nothing, so no
    index is injected and the codeword does not count in CW_INJECTED. Returns (received,
    flags, indices injected)."""
    z = (-prof.n) % p_lanes
    rx = list(received)
    fl = list(flags)
    hit = []
    mask = sym & ((1 << prof.m) - 1)
    if beat >= (prof.n + z) // p_lanes or (mask == 0 and not erase):
        return rx, fl, hit
    for lane in range(p_lanes):
        if not lanes >> lane & 1:
            continue
        s = beat * p_lanes + lane - z
        if 0 <= s < prof.stored:
            rx[s] ^= mask
            if erase:
                fl[s] = True
            hit.append(s)
    return rx, fl, hit
