"""The monitor model's rule for the codewords of a failed job (the architecture chapter,
"Codewords of a failed job") on its own, before it judges the design: the codewords that reach
a decision from the copy-0 bytes delivered (the whole job, or up to the codeword cut short, a
whole dummy codeword at a boundary); the split read back from hand-made trace entries (a
decided prefix with the model's decisions, then discarded entries) and every defect of such a
trace refused (a missing, doubled or extra codeword, a decided codeword after a discarded one,
a wrong decision, discarded detail with counts); the events of a failed job (decisions, the
AXI error anywhere between dispatch and completion, the failed completion without counts) and
their order check; the counters of a failed job (decided codewords counted as decoded, the
others in CW_DISCARDED only); the output areas a failed job may write; the delivered bytes
from a monitor's R beats (a prefix, holes refused)."""

import random
from dataclasses import dataclass, replace

import cocotb

from model.dbg_model import (TEV, CounterModel, FailedSplit, TraceEntry, check_trace_order,
                             codewords_reached, copy0_delivered, decision_detail,
                             discarded_detail, job_trace_events, match_trace,
                             split_from_trace)
from model.top_model import (CPL_ABORTED, CPL_READ_ERROR, OP_DECODE, PKGC, SHIPPED_PROFILES,
                             UNC_DISCARDED, Descriptor, RsCode, discarded_record,
                             expect_decode_job, failed_job_output)


@dataclass
class _Beat:
    cycle: int
    id: int
    lo: int
    hi: int
    resp: int = 0


class _Monitor:
    def __init__(self, nb, beats):
        self.nb = nb
        self.r = beats


def _job(rng, prof, count, tag=0x66):
    code = RsCode(prof)
    rxs = []
    for c in range(count):
        rx = code.transmitted(code.encode([rng.randrange(1 << prof.m) for _ in range(prof.k)]))
        for s in rng.sample(range(prof.stored), [0, 1, prof.t, prof.t + 1][c % 4]):
            rx[s] ^= rng.randrange(1, 1 << prof.m)
        rxs.append(rx)
    desc = Descriptor(OP_DECODE, 0, count, tag, src0=0x1003, dst=0x9005)
    job = expect_decode_job(0, tag, desc, prof, rxs)
    job.src, job.dst = 0x1003, 0x9005
    job.sq_index = 2
    job.sq_index_seq = 0
    return job


def _entries(job, split, ts0=100):
    out = []
    for c in range(split.reached):
        w2, w3 = (decision_detail(job.records[c]) if c < split.decided else
                  discarded_detail(c))
        out.append(TraceEntry(ts=ts0 + 20 * c, type=TEV["CW_DECISION"], queue=job.queue,
                              slot=1, tag=job.tag, w2=w2, w3=w3))
    return out


def check_rule(rng, prof):
    cwb = prof.cw_bytes
    assert codewords_reached(0, 8, cwb) == 1
    assert codewords_reached(3 * cwb, 8, cwb) == 4
    assert codewords_reached(3 * cwb + 1, 8, cwb) == 4
    assert codewords_reached(4 * cwb - 1, 8, cwb) == 4
    assert codewords_reached(8 * cwb - 1, 8, cwb) == 8
    assert codewords_reached(8 * cwb, 8, cwb) == 8
    rec = discarded_record(3)
    assert (rec.uncorrectable, rec.reason, rec.n_errors, rec.n_erasures) == (1, UNC_DISCARDED,
                                                                             0, 0)
    assert discarded_detail(3) == decision_detail(rec)
    job = _job(rng, prof, 8)
    split = FailedSplit(CPL_ABORTED, decided=3, reached=6)
    ents = _entries(job, split)
    m, errs = split_from_trace(ents, job, 6)
    assert (m, errs) == (3, [])
    # every defect is refused
    defects = {
        "missing": ents[:5],
        "doubled": ents + [ents[4]],
        "extra": ents + _entries(job, FailedSplit(CPL_ABORTED, 3, 7))[6:],
        "decided after discarded": ents[:4] + _entries(
            job, FailedSplit(CPL_ABORTED, 6, 6))[4:5] + ents[5:],
    }
    wrong = [replace(e) for e in ents]
    wrong[1].w2 ^= 1 << 16
    defects["wrong decision"] = wrong
    counted = [replace(e) for e in ents]
    counted[4].w2 |= 1 << 16
    defects["discarded with counts"] = counted
    for what, d in defects.items():
        assert split_from_trace(d, job, 6)[1], what
    # events and order: the AXI error between dispatch and completion, anywhere
    split.axi_errors = [(2, PKGC["RS_COPY0"])]
    evs = job_trace_events(job, 16, failed=split)
    types = [e.type for e in evs]
    assert types == [TEV["DESC_ACCEPTED"], TEV["JOB_DISPATCHED"], TEV["FIRST_READ"]] + [
        TEV["CW_DECISION"]] * 6 + [TEV["AXI_ERROR"], TEV["COMPLETION"]]
    assert evs[-1].w2 == CPL_ABORTED and evs[-1].w3 == 0
    assert evs[-2].w2 == 2 | PKGC["RS_COPY0"] << 4 and not evs[-2].ordered
    ts = {TEV["DESC_ACCEPTED"]: 10, TEV["JOB_DISPATCHED"]: 20, TEV["FIRST_READ"]: 30}
    ent = [TraceEntry(ts=ts[e.type], type=e.type, queue=0, slot=1 if e.type != 1 else 0,
                      tag=e.tag, w2=e.w2, w3=e.w3) for e in evs[:3]]
    ent += _entries(job, split, 100)
    axi = TraceEntry(ts=150, type=TEV["AXI_ERROR"], queue=0, slot=1, tag=job.tag,
                     w2=evs[-2].w2, w3=0)
    cpl = TraceEntry(ts=400, type=TEV["COMPLETION"], queue=0, slot=1, tag=job.tag,
                     w2=CPL_ABORTED, w3=0)
    pairs, extra, missing = match_trace(ent + [axi, cpl], evs)
    assert not extra and not missing
    assert check_trace_order(pairs, 4) == []
    axi.ts = 500
    pairs, _, _ = match_trace(ent + [axi, cpl], evs)
    assert check_trace_order(pairs, 4)
    # a job aborted at its dispatch: no traffic, no decision, the check status aborted
    none = job_trace_events(job, 16, failed=FailedSplit(CPL_ABORTED, traffic=False))
    assert [e.type for e in none] == [TEV["DESC_ACCEPTED"], TEV["JOB_DISPATCHED"],
                                      TEV["COMPLETION"]]
    assert none[1].w2 >> 24 == CPL_ABORTED
    # counters
    cm = CounterModel(prof.t)
    cm.add_failed_job(job, FailedSplit(CPL_READ_ERROR, decided=3, reached=6))
    ref = CounterModel(prof.t)
    for r in job.records[:3]:
        ref.add_decision(r)
    names = ["CW_DECODED", "CW_DISCARDED", "SYM_CORRECTED", "ERASURES", "HIST_UNC",
             "UNC_ROOT_COUNT", "UNC_DEGREE_FAIL"] + [f"HIST{b}" for b in range(prof.t + 1)]
    want = ref.expected(names)
    want["CW_DISCARDED"] = 3
    assert cm.expected(names) == want
    # output areas
    areas = failed_job_output(job, 3)
    assert len(areas) == 16
    assert [a[2] for a in areas] == [True] * 3 + [False] * 5 + [True] * 3 + [False] * 5
    assert areas[9][0] == job.rec_addr - job.desc.dst + 8
    assert areas[9][1] == job.records[1].pack()
    assert areas[2][1] == job.dst_bytes[2 * cwb:3 * cwb]
    # delivered bytes from the R beats: a prefix of the source's bus words
    nb = 16
    words = list(range(job.src // nb * nb, job.src + 3 * cwb + 40, nb))
    beats = [_Beat(5 + i, PKGC["RS_COPY0"], w, w + nb) for i, w in enumerate(words)]
    d, worst, errs = copy0_delivered(_Monitor(nb, beats), job)
    assert not errs and worst == 0 and d == words[-1] + nb - job.src
    beats[-3].resp = 2
    assert copy0_delivered(_Monitor(nb, beats), job)[1] == 2
    assert copy0_delivered(_Monitor(nb, beats[:4] + beats[5:]), job)[2]


@cocotb.test()
async def static_discard_model(dut):
    rng = random.Random(7)
    for cfg in ("enterprise", "boot"):
        for prof in SHIPPED_PROFILES[cfg]:
            check_rule(rng, prof)
