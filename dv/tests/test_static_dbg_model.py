"""The monitor model on its own, before it judges the design: the halt snapshot computed with
galois against a decoder's own use of it (every errata root of the locator, Forney magnitudes
from the high-order evaluator, Omega = S*Lambda mod x^(n-k), T = S*Gamma mod x^(n-k)) and
against reedsolo's correction; the injection lane map at the pad lanes, the first and last
symbols, punctured lanes and past the last beat; the coalescing model on hand-worked
sequences; the counter model's identities; trace events and matching."""

import random

import cocotb

from model.dbg_model import (CoalesceModel, CounterModel, TEV, TraceEntry, check_counter_identities,
                             halt_expect, inject_codeword, job_trace_events, match_trace,
                             same_up_to_scale)
from model.top_model import (GF, SHIPPED_PROFILES, Descriptor, OP_DECODE, Profile, RsCode,
                             expect_decode_job)


def check_halt(rng, prof):
    code = RsCode(prof)
    gf = GF(prof.m)
    nk = prof.nk
    cw = code.encode([rng.randrange(1 << prof.m) for _ in range(prof.k)])
    tx = code.transmitted(cw)
    e = rng.randint(0, nk - prof.punct)
    v = (nk - prof.punct - e) // 2
    pos = rng.sample(range(prof.stored), v + e)
    errs, eras = pos[:v], pos[v:]
    rx = list(tx)
    for s in errs:
        rx[s] ^= rng.randrange(1, 1 << prof.m)
    for s in eras:
        rx[s] ^= rng.randrange(1 << prof.m)
    flags = [s in eras for s in range(prof.stored)]
    h = halt_expect(prof, rx, flags, errs)
    assert h.degree == v + e + prof.punct and h.n_erasures == e + prof.punct
    # Omega from the low-order product; errata syndromes (the erasure unit's output) from Gamma.
    full = gf.poly_mul(h.syndromes, h.locator)
    assert full[:nk] == h.evaluator
    width = max(len(full) - nk, len(h.evaluator_high))
    assert (full[nk:] + [0] * width)[:width] == (h.evaluator_high + [0] * width)[:width]
    e = h.n_erasures
    assert (gf.poly_mul(h.syndromes, h.erasure_locator) + [0] * nk)[e:e + nk] == h.modified
    dres = code.decode(rx, flags)
    assert dres.ok and dres.out == tx
    n = prof.n
    roots = [n - 1 - s for s in errs + eras] + list(range(prof.punct))
    dl = [h.locator[j] if j % 2 else 0 for j in range(1, len(h.locator))]
    for i in roots:
        xinv = gf.apow(-i)
        assert gf.poly_eval(h.locator, xinv) == 0
        # Forney with the low-order evaluator ...
        mag = gf.mul(gf.apow(i * (1 - prof.fcr)),
                     gf.mul(gf.poly_eval(h.evaluator, xinv), gf.inv(gf.poly_eval(dl, xinv))))
        s = n - 1 - i
        want = (rx[s] if s < prof.stored else 0) ^ cw[s]
        assert mag == want, f"{prof.name()}: Forney magnitude at position {i}"
    c = same_up_to_scale([gf.mul(7, x) for x in h.locator], h.locator, gf.mul, gf.inv)
    assert c == 7
    bad = list(h.locator)
    bad[-1] ^= 1
    assert same_up_to_scale(bad, h.locator, gf.mul, gf.inv) in (None, 1) and bad != h.locator


@cocotb.test()
async def static_dbg_model(dut):
    rng = random.Random(5)
    profiles = SHIPPED_PROFILES["enterprise"] + SHIPPED_PROFILES["boot"] + [
        Profile(0, 100, 84, fcr=3), Profile(1, 200, 180, fcr=5, punct=2)]
    for prof in profiles:
        for _ in range(3):
            check_halt(rng, prof)
    # Injection map: RS(255,239) at P = 16 has one front-pad lane.
    p = Profile(0, 255, 239)
    rx = [0] * p.stored
    fl = [False] * p.stored
    r, f, hit = inject_codeword(p, 16, rx, fl, 0b11, 0, 0x3A5, False)
    assert hit == [0] and r[0] == 0xA5 and not any(f)
    r, f, hit = inject_codeword(p, 16, rx, fl, 1 | 1 << 15, 15, 1, True)
    assert hit == [239, 254] and f[239] and f[254]
    assert inject_codeword(p, 16, rx, fl, 0xFFFF, 16, 1, False)[2] == []
    pp = Profile(0, 60, 40, punct=3)  # z = 4 at P = 16; the last 3 positions are punctured
    hit = inject_codeword(pp, 16, [0] * pp.stored, [False] * pp.stored, 0xFFFF, 3, 1, False)[2]
    assert hit == list(range(44, 57)), hit
    # Coalescing: count 3, then a timeout, then timeout 0, then a threshold lowered.
    m = CoalesceModel(3, 0xFFFF)
    for c in (10, 20, 30, 40):
        m.land(c)
    assert m.events == [30] and m.pending == 1
    m.set(4, 100, 50)
    m.advance(200)
    assert m.events == [30, 140]
    m.land(300, irq=False)
    m.set(0, 0, 310)
    m.land(320)
    assert m.events == [30, 140, 320]
    m.set(8, 0xFFFF, 330)
    m.land(340)
    m.land(350)
    m.set(2, 0xFFFF, 360)
    assert m.events[-1] == 360 and m.pending == 0
    # Counters and trace events of a decode job.
    code = RsCode(p)
    txs = [code.transmitted(code.encode([rng.randrange(256) for _ in range(p.k)]))
           for _ in range(3)]
    rxs = [list(t) for t in txs]
    rxs[1][5] ^= 1
    for s in range(9):
        rxs[2][s * 7] ^= 3
    job = expect_decode_job(0, 0x55, Descriptor(OP_DECODE, 0, 3, 0x55), p, rxs)
    job.sq_index = 4
    job.sq_index_seq = 0
    cm = CounterModel(16)
    cm.add_job(job)
    vals = cm.expected(["CW_DECODED", "HIST_UNC", "UNC_ERASURE_OVF", "UNC_DEGREE_FAIL",
                        "UNC_ROOT_COUNT"] + [f"HIST{b}" for b in range(17)])
    unc = job.records[2].uncorrectable
    assert vals["CW_DECODED"] == 3 and vals["HIST0"] == 1 and vals["HIST1"] == 1
    assert vals["HIST_UNC"] == unc and not check_counter_identities(vals, 16)
    evs = job_trace_events(job, 8)
    assert [e.type for e in evs] == [TEV["DESC_ACCEPTED"], TEV["JOB_DISPATCHED"],
                                     TEV["FIRST_READ"]] + [TEV["CW_DECISION"]] * 3 + [
                                         TEV["COMPLETION"]]
    assert evs[0].w2 == 5 and evs[1].w2 == 3 and evs[4].w2 == 1 | 1 << 16
    assert evs[-1].w2 == 0 | 3 << 16 and evs[-1].w3 == job.n_sym
    entries = [TraceEntry(ts=i, type=e.type, queue=e.queue, slot=1, tag=e.tag, w2=e.w2,
                          w3=e.w3) for i, e in enumerate(evs[:-1])]
    pairs, extra, missing = match_trace(entries, evs)
    assert len(pairs) == 6 and not extra and len(missing) == 1
    words = [7, 4 | 3 << 4 | 2 << 8 | 0xBEEF << 16, 9, 1]
    en = TraceEntry.unpack(words)
    assert (en.ts, en.type, en.queue, en.slot, en.tag, en.w2, en.w3) == (7, 4, 3, 2, 0xBEEF, 9, 1)
