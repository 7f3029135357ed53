"""The monitor model on its own, before it judges the design. The halt snapshot computed with
galois against a decoder's own use of it: the error locator sigma has its roots at the errors
and nowhere else, Gamma at the erasures, psi = sigma*Gamma; the classic evaluator S*psi mod
x^(n-k) and the window's high-order evaluator (coefficients n-k.. of S*psi) give the errata
values by Forney's formula in both of the specification's forms (psi_odd = sigma_odd*Gamma +
sigma*Gamma_odd), T = S*Gamma from e on; reedsolo corrects the word. Beyond the radius: sigma
is given exactly when the top model's decision is not a degree failure, and is then the
shortest recurrence of the errata syndromes. The common-scale comparison finds one factor and
refuses a coefficient off or a second factor; the snapshot judge of the halt test accepts a
correct window at any scale and refuses each single defect (the errata locator in the sigma
block among them). Then the injection lane map at the pad lanes,
the first and last symbols, punctured lanes and past the last beat; the coalescing model on
hand-worked sequences; the counter model's identities and rebuild flags; trace events and
matching."""

import random
from collections import Counter

import cocotb

from model.dbg_model import (CoalesceModel, CounterModel, TEV, TraceEntry, check_counter_identities,
                             check_halt_snapshot, decision_detail, halt_expect, inject_codeword,
                             job_trace_events, match_trace, same_common_scale,
                             same_up_to_scale)
from model.top_model import (GF, SHIPPED_PROFILES, Descriptor, OP_DECODE, UNC_DEGREE_FAIL,
                             UNC_ROOT_COUNT, Profile, RsCode, StatusRecord,
                             expect_decode_job)


def odd_part(p):
    return [x if j % 2 else 0 for j, x in enumerate(p)]


def received_word(rng, prof, code, n_err, n_era):
    """A codeword with n_err errors (non-zero) and n_era erasures (any value) at distinct
    stored positions: (codeword, received, flags, error indices)."""
    cw = code.encode([rng.randrange(1 << prof.m) for _ in range(prof.k)])
    rx = code.transmitted(cw)
    pos = rng.sample(range(prof.stored), n_err + n_era)
    errs, eras = pos[:n_err], pos[n_err:]
    for s in errs:
        rx[s] ^= rng.randrange(1, 1 << prof.m)
    for s in eras:
        rx[s] = rng.randrange(1 << prof.m)
    return cw, rx, [s in eras for s in range(prof.stored)], errs


def check_halt(rng, prof, e=None):
    """A correctable codeword at full capacity: 2v + e = n-k (punctured positions in e)."""
    code = RsCode(prof)
    gf = GF(prof.m)
    nk = prof.nk
    n = prof.n
    cap = nk - prof.punct
    e = rng.randint(0, cap) if e is None else e
    v = (cap - e) // 2
    cw, rx, flags, errs = received_word(rng, prof, code, v, e)
    h = halt_expect(prof, rx, flags, errs)
    e = h.n_erasures
    assert h.defined and h.degree == v and h.bm_length == v and e == sum(flags) + prof.punct
    assert len(h.error_locator) == v + 1 and h.error_locator[0] == 1
    assert len(h.erasure_locator) == e + 1 and h.erasure_locator[0] == 1
    assert h.errata_locator == gf.poly_mul(h.error_locator, h.erasure_locator)
    # Roots: sigma at the errors only, Gamma at the erasures only.
    err_pos = {n - 1 - s for s in errs}
    era_pos = {n - 1 - s for s, f in enumerate(flags) if f} | set(range(prof.punct))
    for i in range(n):
        xinv = gf.apow(-i)
        assert (gf.poly_eval(h.error_locator, xinv) == 0) == (i in err_pos), i
        assert (gf.poly_eval(h.erasure_locator, xinv) == 0) == (i in era_pos), i
    # The evaluators from the product; errata syndromes (the erasure unit's output) from Gamma.
    full = gf.poly_mul(h.syndromes, h.errata_locator) + [0] * (2 * nk)
    assert full[:nk] == h.evaluator
    assert full[nk:2 * nk] == h.evaluator_high and not any(full[2 * nk:])
    assert (gf.poly_mul(h.syndromes, h.erasure_locator) + [0] * nk)[e:e + nk] == h.modified
    dres = code.decode(rx, flags)
    assert dres.ok and dres.out == code.transmitted(cw) and dres.n_err == h.degree
    # psi_odd as the specification writes it.
    sg, gm = h.error_locator, h.erasure_locator
    psi_odd = [a ^ b for a, b in zip(
        gf.poly_mul(odd_part(sg), gm) + [0] * (2 * nk + 2),
        gf.poly_mul(sg, odd_part(gm)) + [0] * (2 * nk + 2))]
    assert (psi_odd[:len(h.errata_locator)] == odd_part(h.errata_locator)
            and not any(psi_odd[len(h.errata_locator):]))
    dpsi = [h.errata_locator[j] if j % 2 else 0 for j in range(1, len(h.errata_locator))]
    for i in sorted(err_pos | era_pos):
        xinv = gf.apow(-i)
        s = n - 1 - i
        want = (rx[s] if s < prof.stored else 0) ^ cw[s]
        # ... with the classic evaluator and psi' ...
        mag = gf.mul(gf.apow(i * (1 - prof.fcr)),
                     gf.mul(gf.poly_eval(h.evaluator, xinv), gf.inv(gf.poly_eval(dpsi, xinv))))
        assert mag == want, f"{prof.name()}: classic Forney magnitude at position {i}"
        # ... and with the window's high-order evaluator and psi_odd.
        hi = gf.mul(gf.apow(-i * (prof.fcr + nk)),
                    gf.mul(gf.poly_eval(h.evaluator_high, xinv),
                           gf.inv(gf.poly_eval(psi_odd, xinv))))
        assert hi == want, f"{prof.name()}: high-order Forney magnitude at position {i}"
    # The common scale: one factor for sigma and omega together.
    c = same_up_to_scale([gf.mul(7, x) for x in h.error_locator], h.error_locator, gf.mul,
                         gf.inv)
    assert c == 7
    bad = list(h.error_locator)
    bad[-1] ^= 1
    assert same_up_to_scale(bad, h.error_locator, gf.mul, gf.inv) in (None, 1) and \
        bad != h.error_locator
    t2 = 2 * 16
    ws = [gf.mul(5, x) for x in h.error_locator] + [0] * (t2 + 1 - len(h.error_locator))
    wo = [gf.mul(5, x) for x in h.evaluator_high] + [0] * (t2 - nk)
    assert same_common_scale(ws, h.error_locator, wo, h.evaluator_high, gf.mul, gf.inv) == 5
    if any(h.evaluator_high):
        wo2 = [gf.mul(6, x) for x in h.evaluator_high]
        assert same_common_scale(ws, h.error_locator, wo2, h.evaluator_high, gf.mul,
                                 gf.inv) is None
        k = next(j for j, x in enumerate(wo) if x)
        wo3 = list(wo)
        wo3[k] ^= 1
        assert same_common_scale(ws, h.error_locator, wo3, h.evaluator_high, gf.mul,
                                 gf.inv) is None
    ws4 = ws + [1]
    assert same_common_scale(ws4, h.error_locator, wo, h.evaluator_high, gf.mul,
                             gf.inv) is None
    return v, e


def check_beyond(rng, prof, counts):
    """A codeword beyond the radius (2v + e > n-k, no overflow): what the model gives of sigma
    against the top model's decision."""
    code = RsCode(prof)
    gf = GF(prof.m)
    nk = prof.nk
    n = prof.n
    cap = nk - prof.punct
    e = rng.randint(0, cap)
    v = min((cap - e) // 2 + rng.randint(1, 3), prof.stored - e)
    cw, rx, flags, errs = received_word(rng, prof, code, v, e)
    h = halt_expect(prof, rx, flags, errs)
    e = h.n_erasures
    dres = code.decode(rx, flags)
    counts[(dres.ok, dres.reason)] += 1
    assert h.bm_length is not None
    if not dres.ok and dres.reason == UNC_DEGREE_FAIL:
        assert not h.defined, f"{prof.name()}: sigma given for a degree failure"
        assert h.degree is None and h.evaluator_high is None
        return
    assert dres.ok or dres.reason == UNC_ROOT_COUNT, dres.reason
    assert h.defined, f"{prof.name()}: no sigma without a degree failure"
    big_l = h.bm_length
    sg = h.error_locator
    assert h.degree == big_l == len(sg) - 1 and 2 * big_l + e <= nk and sg[0] == 1
    t = h.modified[:nk - e]
    for j in range(big_l, nk - e):
        acc = 0
        for i in range(big_l + 1):
            acc ^= gf.mul(sg[i], t[j - i])
        assert acc == 0, f"{prof.name()}: sigma does not generate T at {j}"
    assert h.errata_locator == gf.poly_mul(sg, h.erasure_locator)
    full = gf.poly_mul(h.syndromes, h.errata_locator) + [0] * (2 * nk)
    assert full[nk:2 * nk] == h.evaluator_high
    era_pos = {n - 1 - s for s, f in enumerate(flags) if f} | set(range(prof.punct))
    roots = [i for i in range(n) if i not in era_pos and gf.poly_eval(sg, gf.apow(-i)) == 0]
    if dres.ok:
        assert len(roots) == big_l and dres.n_err == big_l
    else:
        assert len(roots) != big_l


def window_snapshot(h, rec, t_max, c, gf):
    """The snapshot a correct design gives for `h` and decision `rec`, sigma and Omega scaled
    by c, in MonitorAccess.halt_snapshot's form."""
    t2 = 2 * t_max

    def fit(v, width):
        return (list(v) + [0] * width)[:width]

    sg = h.error_locator or [1]
    om = h.evaluator_high or []
    return {"SYND": fit(h.syndromes, t2), "TSYN": fit(h.modified, t2),
            "GAMMA": fit(h.erasure_locator, t2 + 1),
            "SIGMA": fit([gf.mul(c, x) for x in sg], t2 + 1),
            "OMEGA": fit([gf.mul(c, x) for x in om], t2),
            "dec": {"ok": int(not rec.uncorrectable), "reason": rec.reason,
                    "fail": int(rec.reason == UNC_DEGREE_FAIL), "overflow": 0,
                    "n_err": rec.n_errors, "n_era": rec.n_erasures,
                    "degree": h.degree if h.defined else 0},
            "era": {"count": h.n_erasures, "overflow": 0}}


def check_snapshot_judge(rng, prof):
    """check_halt_snapshot accepts a correct snapshot at any common scale and refuses each
    single defect: the errata locator (the former window content) in the sigma block, Omega in
    another scale, a coefficient above T_MAX, the errata degree, a changed errata syndrome or
    Gamma coefficient, FAIL set; beyond the radius it checks sigma only without a degree
    failure."""
    t_max = 16
    code = RsCode(prof)
    gf = GF(prof.m)
    cap = prof.nk - prof.punct
    e = max(1, cap // 3)
    v = (cap - e) // 2
    _, rx, flags, errs = received_word(rng, prof, code, v, e)
    h = halt_expect(prof, rx, flags, errs)
    d = code.decode(rx, flags)
    rec = StatusRecord(0, d.n_err, d.n_era, int(not d.ok), d.reason)
    c = rng.randrange(2, 1 << prof.m)

    def judge(snap, want_ok=True, hh=h, r=rec, n=v):
        return check_halt_snapshot(snap, hh, r, want_ok, n, t_max, gf.mul, gf.inv)

    good = window_snapshot(h, rec, t_max, c, gf)
    assert judge(good) == [], judge(good)
    assert h.error_locator != h.errata_locator
    defects = []
    s = window_snapshot(h, rec, t_max, c, gf)
    s["SIGMA"] = ([gf.mul(c, x) for x in h.errata_locator] + [0] * 40)[:2 * t_max + 1]
    defects.append(("errata locator in the sigma block", s))
    assert any(h.evaluator_high)
    s = window_snapshot(h, rec, t_max, c, gf)
    s["OMEGA"] = [gf.mul(c ^ 1, gf.mul(gf.inv(c), x)) for x in s["OMEGA"]]
    defects.append(("Omega in another scale", s))
    s = window_snapshot(h, rec, t_max, c, gf)
    s["SIGMA"][t_max + 1] = 1
    defects.append(("sigma coefficient above T_MAX", s))
    s = window_snapshot(h, rec, t_max, c, gf)
    s["dec"]["degree"] = h.degree + h.n_erasures
    defects.append(("errata degree", s))
    s = window_snapshot(h, rec, t_max, c, gf)
    s["TSYN"][rng.randrange(prof.nk)] ^= 1
    defects.append(("errata syndrome", s))
    s = window_snapshot(h, rec, t_max, c, gf)
    s["GAMMA"][rng.randrange(1, h.n_erasures + 1)] ^= 1
    defects.append(("Gamma", s))
    s = window_snapshot(h, rec, t_max, c, gf)
    s["dec"]["fail"] = 1
    defects.append(("FAIL on a correctable codeword", s))
    for what, s in defects:
        assert judge(s), f"{prof.name()}: {what} not found"
    # Beyond the radius: t+1 errors and one to three erasures (an odd count of errata
    # syndromes makes a degree failure likely, an even one a root-count failure) until both
    # outcomes were seen.
    seen = set()
    for k in range(60):
        _, rx, flags, errs = received_word(rng, prof, code, cap // 2 + 1, 1 + k % 3)
        hu = halt_expect(prof, rx, flags, errs)
        du = code.decode(rx, flags)
        if du.ok:
            continue
        ru = StatusRecord(1, 0, 0, 1, du.reason)
        seen.add(du.reason)
        su = window_snapshot(hu, ru, t_max, c, gf)
        assert judge(su, False, hu, ru, len(errs)) == []
        su["SIGMA"][1] ^= 1
        su["dec"]["degree"] ^= 1
        assert bool(judge(su, False, hu, ru, len(errs))) == (du.reason == UNC_ROOT_COUNT)
        if len(seen) == 2:
            break
    assert seen == {UNC_ROOT_COUNT, UNC_DEGREE_FAIL}, f"{prof.name()}: {seen}"


@cocotb.test()
async def static_dbg_model(dut):
    rng = random.Random(5)
    profiles = SHIPPED_PROFILES["enterprise"] + SHIPPED_PROFILES["boot"] + [
        Profile(0, 100, 84, fcr=3), Profile(1, 200, 180, fcr=5, punct=2)]
    counts = Counter()
    mixed = 0
    for prof in profiles:
        for _ in range(3):
            v, e = check_halt(rng, prof)
            mixed += v > 0 and e > 0
        v, e = check_halt(rng, prof, (prof.nk - prof.punct) // 3)
        assert v > 0 and e > 0
        for _ in range(12):
            check_beyond(rng, prof, counts)
        check_snapshot_judge(rng, prof)
    assert counts[(False, UNC_ROOT_COUNT)] and counts[(False, UNC_DEGREE_FAIL)], counts
    dut._log.info(f"halt model: {4 * len(profiles)} correctable codewords ({mixed} random ones "
                  f"with errors and erasures), beyond the radius: {dict(counts)}")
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
    # Rebuild flags (record byte 4 bits 4..6): a rebuilt decision counts in CW_REBUILT and, as
    # a correctable one with n_err 0, in CW_DECODED, HIST0 and ERASURES; e = n-k also in
    # CW_UNCHECKED; a fallback counts in CW_FALLBACK with its Chien verdict; the trace entry
    # carries the three flags in word 3 bits 6:4.
    cm = CounterModel(16)
    rebuilt = StatusRecord(cw_idx=0, n_errors=0, n_erasures=5, uncorrectable=0, reason=0,
                           rebuilt=1)
    full = StatusRecord(cw_idx=1, n_errors=0, n_erasures=16, uncorrectable=0, reason=0,
                        rebuilt=1, unchecked=1)
    fell = StatusRecord(cw_idx=2, n_errors=0, n_erasures=0, uncorrectable=1,
                        reason=UNC_DEGREE_FAIL, fallback=1)
    for rec in (rebuilt, full, fell):
        cm.add_decision(rec)
    vals = cm.expected(["CW_DECODED", "CW_REBUILT", "CW_FALLBACK", "CW_UNCHECKED", "HIST0",
                        "HIST_UNC", "ERASURES", "SYM_CORRECTED", "UNC_DEGREE_FAIL"])
    assert vals == {"CW_DECODED": 3, "CW_REBUILT": 2, "CW_FALLBACK": 1, "CW_UNCHECKED": 1,
                    "HIST0": 2, "HIST_UNC": 1, "ERASURES": 21, "SYM_CORRECTED": 0,
                    "UNC_DEGREE_FAIL": 1}, vals
    assert decision_detail(rebuilt) == (0 | 5 << 24, 1 << 4)
    assert decision_detail(full) == (1 | 16 << 24, 1 << 4 | 1 << 6)
    assert decision_detail(fell) == (2, 1 | UNC_DEGREE_FAIL << 1 | 1 << 5)
    assert decision_detail(job.records[0])[1] & 0x70 == 0
    words = [7, 4 | 3 << 4 | 2 << 8 | 0xBEEF << 16, 9, 1]
    en = TraceEntry.unpack(words)
    assert (en.ts, en.type, en.queue, en.slot, en.tag, en.w2, en.w3) == (7, 4, 3, 2, 0xBEEF, 9, 1)
