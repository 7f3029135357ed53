"""Error injection (INJ_* registers) while the decode stream is back-pressured. The memory's W
channel alternates long stalls (150 to 400 cycles) with stretches of flow broken by short stalls
(1 to 4 cycles), B has long gaps now and then and R short ones, and the read-ahead allowance is
fixed (PACE_CTRL) so that the reads run far enough ahead: the corrected codewords back up behind
the write port, the codeword buffer's slots fill, and the decode fork, then the injection stage
and the packer, stop and go within the codewords. So a beat waits in the injection stage's
register stage while the fork is stalled, and the stage's selection and beat count are carried
across stalls, with and without a next beat waiting behind it (the GF(2^10) packer leaves gaps).
STALL_PACK (the packer's output valid and not ready) must count at least MIN_PACK_STALL cycles
in every case: a case whose back-pressure did not reach the packer fails.

The stimulus is built so that a misplaced injection changes the outcome, not only a lost one
(the model, dv/model/dbg_model.py inject_codeword, applies the injection as the monitor
chapter's "Error injection" says; dv/model/top_model.py decodes). With L lanes injected:
  * "cancel" codewords hold, in memory, the injection mask as an error at every position the
    injection hits, plus t other errors: injected at the right beat and lanes, the codeword
    has t errors and is corrected; lost, applied twice (cancelled), or applied at another beat
    or lane, it has more than t errors and is not;
  * "add" codewords hold t - L errors elsewhere: the injection brings them to exactly t;
    applied at two beats or to more lanes they are not corrected, lost they count L fewer
    corrected symbols;
  * one "unc" codeword per job holds t - L + 1 errors elsewhere: the injection pushes it past
    t, it is written unmodified, so its destination bytes show the injected symbols where they
    landed (a draw that decodes to another codeword is drawn again);
  * "decoy" codewords (not selected) hold the mask at the same positions plus at most t - L
    other errors: an injection that wrongly reaches them cancels errors and lowers their count.
Before each job runs, the model checks the stimulus: every codeword decides as its kind says,
and with the injection lost, one beat early or late, on lanes shifted by one, at two
consecutive beats, in the next codeword instead of the selected one, or in every codeword,
some codeword's bytes or record differ from the expectation (else the test fails).

Cases, each run under the stalls with CW_INJECTED from snapshots around it and INJ_CTRL.ARM
read after it:
  * EVERY with BY_TAG, four rounds (GF(2^8), GF(2^10), GF(2^8), GF(2^10)), each at a random
    middle beat and lane mask: a job of cancel and add codewords and one unc codeword, selected
    by its tag, and behind it at once a job of another tag (decoys only), so the selection
    changes at a job boundary inside the held stream; ARM stays set;
  * EVERY with BY_INDEX and ERASE: a GF(2^10) job, one codeword selected by its index at the
    codeword's last beat, a 10-bit mask, the injected lanes flagged as erasures (the selected
    codeword holds the mask at those positions plus t - ceil(L/2) errors: corrected only with
    the injected lanes flagged and repaired); every other codeword a decoy;
  * one-shot with BY_INDEX: a GF(2^8) job, the first beat (front-pad lane 0 in the mask,
    injecting nothing there), mask bits 9:8 set (ignored in GF(2^8)), one codeword in the
    middle of the job selected: ARM clears and only that codeword is injected.
Destination bytes, status records and completions from the scoreboard, the whole memory at the
end; CW_INJECTED as the model counts the codewords that got at least one injected lane."""

import random

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.regmap import M, R
from model.dbg_model import inject_codeword
from model.top_model import (OP_DECODE, Descriptor, RsCode, expect_decode_job, pack_symbols,
                             roundup16)

MIN_PACK_STALL = 200  # cycles of packer back-pressure required in every case
ROUND_PROFILES = (0, 1, 0, 1)  # shipped profile of each round of the EVERY-by-tag case
READ_AHEAD = 1024  # PACE_CTRL.BYTES: about four RS(255,*) codewords
MAX_DRAWS = 20  # draws of a codeword's errors until it decides as its kind says


class InjectStallError(AssertionError):
    pass


def w_pauses(rng):
    """W ready: a long stall (150..400 cycles), then 80..300 cycles of flow with short stalls
    (1..4 cycles, started with probability 0.15 a cycle), repeated."""
    while True:
        for _ in range(rng.randint(150, 400)):
            yield True
        for _ in range(rng.randint(80, 300)):
            if rng.random() < 0.15:
                for _ in range(rng.randint(1, 4)):
                    yield True
            yield False


def b_pauses(rng):
    """B valid: now and then a long gap (50..300 cycles), which holds the write bursts."""
    while True:
        if rng.random() < 0.002:
            for _ in range(rng.randint(50, 300)):
                yield True
        yield False


def n_beats(prof, P):
    return (prof.n + (-prof.n) % P) // P


def inj_positions(prof, P, lanes, beat):
    """Transmission indices the injection hits in a selected codeword (the model)."""
    _, _, hit = inject_codeword(prof, P, [0] * prof.stored, [False] * prof.stored, lanes, beat,
                                1, False)
    return hit


def pick_lanes(rng, prof, P, beat, count):
    """`count` lanes of `beat` that hold codeword positions."""
    z = (-prof.n) % P
    ok = [ln for ln in range(P) if 0 <= beat * P + ln - z < prof.stored]
    return sum(1 << ln for ln in rng.sample(ok, count))


def codeword_changes(rng, prof, kind, inj, mask):
    """Changes {transmission index: XOR} of one codeword of the given kind (module docstring);
    inj: the positions the injection hits, mask: the injected XOR in the profile's field."""
    t, n_inj = prof.t, len(inj)
    ch = {}
    if kind in ("cancel", "decoy", "cancel_era"):
        ch.update({s: mask for s in inj})
    n_other = {"cancel": t, "add": t - n_inj, "unc": t - n_inj + 1,
               "decoy": rng.randint(0, t - n_inj), "cancel_era": t - (n_inj + 1) // 2}[kind]
    free = [s for s in range(prof.stored) if s not in inj]
    for s in rng.sample(free, n_other):
        ch[s] = rng.randrange(1, 1 << prof.m)
    return ch


def kind_decides(kind, prof, n_inj, r):
    """Whether the model's decision r of a codeword (injection applied) is its kind's."""
    return {"cancel": r.ok and r.n_err == prof.t,
            "add": r.ok and r.n_err == prof.t,
            "unc": not r.ok,
            "decoy": r.ok,
            "cancel_era": r.ok and r.n_era == n_inj}[kind]


def outcome(prof, P, received, selected, lanes_beats, sym, erase):
    """Per codeword (stored output, ok, n_err, n_era, reason) with the injection applied at
    every (lanes, beat) of lanes_beats in the codewords c with selected(c)."""
    code = RsCode(prof)
    res = []
    for c, rx in enumerate(received):
        fl = [False] * prof.stored
        if selected(c):
            for lanes, beat in lanes_beats:
                rx, fl, _ = inject_codeword(prof, P, rx, fl, lanes, beat, sym, erase)
        r = code.decode(rx, fl if erase else None, check=False)
        res.append((tuple(r.out), r.ok, r.n_err if r.ok else 0, r.n_era, r.reason))
    return res


def insensitive(prof, P, received, selected, lanes, beat, sym, erase):
    """The misplaced injections whose outcome equals the right one's (the stimulus must make
    this empty): lost, one beat early or late, lanes shifted by one, at two consecutive beats,
    in the next codeword instead of the selected one, or in every codeword."""
    want = outcome(prof, P, received, selected, [(lanes, beat)], sym, erase)
    last = n_beats(prof, P) - 1
    rot = ((lanes << 1) | (lanes >> (P - 1))) & ((1 << P) - 1)
    n = len(received)
    chosen = [c for c in range(n) if selected(c)]
    variants = []
    if chosen:
        variants += [("lost", selected, []),
                     ("on lanes shifted by one", selected, [(rot, beat)])]
        if beat < last:
            variants += [("one beat late", selected, [(lanes, beat + 1)]),
                         ("twice (this beat and the next)", selected,
                          [(lanes, beat), (lanes, beat + 1)])]
        if beat > 0:
            variants += [("one beat early", selected, [(lanes, beat - 1)]),
                         ("twice (the beat before and this one)", selected,
                          [(lanes, beat - 1), (lanes, beat)])]
    if chosen and len(chosen) < n:
        variants.append(("in the next codeword instead", lambda c: c > 0 and selected(c - 1),
                         [(lanes, beat)]))
    if len(chosen) < n:
        variants.append(("in every codeword", lambda c: True, [(lanes, beat)]))
    return [name for name, sel, lb in variants
            if outcome(prof, P, received, sel, lb, sym, erase) == want]


@pyuvm.test()
class DbgInjectStallsTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        P = env.params["P"]
        boot = P <= 4
        await fast_registers(env)
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        # A fixed read-ahead allowance (PACE_CTRL.FIXED): the read pacing lets the reads run
        # READ_AHEAD bytes (capped at AXI_MAX_RD x 16 bus words, 256 bytes in boot) further
        # ahead of the write port than its limit of a few codewords, so that a W stall fills
        # every codeword buffer slot (four in enterprise, more than the limit alone covers) and
        # the stream backs up to the packer, while the reorder buffer stays shallow enough for
        # R gaps to leave gaps in the packer's output.
        await env.regs.wr(R["ERS_R_PACE_CTRL"], R["ERS_PACE_FIXED"]
                          | READ_AHEAD << R["ERS_PACE_BYTES_SHIFT"])
        mon = MonitorAccess(env)
        errs = []

        def stalls_on():
            # R gaps first: set_stalls clears every channel it does not name.
            env.mem.set_stalls(prob=0.05, max_run=3, channels=("r",))
            wr = env.mem.ram.write_if
            wr.w_channel.set_pause_generator(w_pauses(random.Random(rng.random())))
            wr.b_channel.set_pause_generator(b_pauses(random.Random(rng.random())))

        def place(tag, prof_idx, kinds, selected, inj, inj_pos):
            """Source data and destination of a decode job; returns (descriptor, src, dst,
            received symbols per codeword)."""
            prof = env.profiles[prof_idx]
            code = RsCode(prof)
            mask = inj["sym"] & ((1 << prof.m) - 1)
            received = []
            for c, kind in enumerate(kinds):
                msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
                tx = code.transmitted(code.encode(msg))
                # Past t a codeword may decode to another codeword: such draws are drawn again.
                for _ in range(MAX_DRAWS):
                    ch = codeword_changes(rng, prof, kind, inj_pos, mask)
                    rx = [x ^ ch.get(s, 0) for s, x in enumerate(tx)]
                    fl = [False] * prof.stored
                    if selected(c):
                        rx_i, fl, _ = inject_codeword(prof, P, rx, fl, inj["lanes"], inj["beat"],
                                                      inj["sym"], inj["erase"])
                    else:
                        rx_i = rx
                    r = code.decode(rx_i, fl if inj["erase"] else None, check=False)
                    if kind_decides(kind, prof, len(inj_pos), r):
                        break
                received.append(rx)
            count = len(kinds)
            cwb = prof.cw_bytes
            src = env.memmap.data(count * cwb, f"job 0x{tag:04x} src")
            dst = env.memmap.data(roundup16(count * cwb) + 8 * count,
                                  f"job 0x{tag:04x} dst+records")
            env.sb.host_write(src, b"".join(pack_symbols(rx, prof.m) for rx in received))
            ext = env.addr_ext.get(0, 0) << 40
            desc = Descriptor(OP_DECODE, prof_idx, count, tag, src0=src | ext, dst=dst | ext)
            return desc, src, dst, received

        async def run_case(what, jobs_spec, inj, min_stall=MIN_PACK_STALL):
            """jobs_spec: list of (tag, prof_idx, kinds, selected(c)); inj: lanes, beat, sym,
            erase, every, tag, index for MonitorAccess.inject."""
            exps, n_hit = [], 0
            for tag, prof_idx, kinds, selected in jobs_spec:
                prof = env.profiles[prof_idx]
                inj_pos = inj_positions(prof, P, inj["lanes"], inj["beat"])
                desc, src, dst, received = place(tag, prof_idx, kinds, selected, inj, inj_pos)
                weak = insensitive(prof, P, received, selected, inj["lanes"], inj["beat"],
                                   inj["sym"], inj["erase"])
                if weak:
                    raise InjectStallError(f"{what}, job 0x{tag:04x}: the stimulus cannot tell "
                                           f"the right injection from one {', '.join(weak)}")
                rx_all, fl_all, hits = [], [], 0
                for c, rx in enumerate(received):
                    fl = [False] * prof.stored
                    if selected(c):
                        rx, fl, hit = inject_codeword(prof, P, rx, fl, inj["lanes"],
                                                      inj["beat"], inj["sym"], inj["erase"])
                        hits += bool(hit)
                    rx_all.append(rx)
                    fl_all.append(fl)
                exp = expect_decode_job(0, tag, desc, prof, rx_all,
                                        fl_all if inj["erase"] else None)
                exp.src, exp.dst = src, dst
                # The stimulus as intended: every kind decides as its name says.
                for c, (kind, r) in enumerate(zip(kinds, exp.results)):
                    if not kind_decides(kind, prof, len(inj_pos), r):
                        raise InjectStallError(f"{what}: codeword {c} ({kind}) decides "
                                               f"ok={r.ok} n_err={r.n_err} n_era={r.n_era}")
                n_hit += hits
                exps.append(exp)
                recs = [(r.n_errors, r.n_erasures, r.uncorrectable) for r in exp.records]
                env.logger.info(f"{what}: job 0x{tag:04x} {prof.name()}, {len(kinds)} "
                                f"codewords, {hits} injected at positions {inj_pos}, records "
                                f"{recs}")
            await mon.inject(inj["lanes"], inj["beat"], inj["sym"], tag=inj.get("tag"),
                             index=inj.get("index"), every=inj["every"], erase=inj["erase"])
            await mon.snap()
            c0 = env.monitor.cycle
            stalls_on()
            await self.run_jobs(0, exps)
            env.mem.set_stalls(0)
            await mon.snap()
            c1 = env.monitor.cycle
            got = await mon.read_counters(["CW_INJECTED", "STALL_PACK", "CW_DECODED"])
            env.logger.info(f"{what}: {c1 - c0} cycles, {got}")
            if got["CW_INJECTED"] != n_hit:
                errs.append(f"{what}: CW_INJECTED {got['CW_INJECTED']}, expected {n_hit}")
            if got["STALL_PACK"] < min_stall:
                errs.append(f"{what}: STALL_PACK {got['STALL_PACK']} < {min_stall}: the "
                            f"back-pressure did not reach the packer")
            ctrl = await mon.rd(M["R_INJ_CTRL"])
            armed = ctrl >> M["INJ_ARM_BIT"] & 1
            if armed != int(inj["every"]):
                errs.append(f"{what}: INJ_CTRL 0x{ctrl:x} after the jobs (ARM "
                            f"{'kept' if armed else 'cleared'})")
            await mon.inject_off()

        def sym_with(m, high):
            """A mask whose low m bits are not zero; bits 9:8 set when `high`."""
            return rng.randrange(1, 1 << m) | (0x300 if high else 0)

        t_lanes = 2 if boot else 3
        # EVERY, BY_TAG: cancel, add and one unc codeword at a middle beat, then decoys; each
        # round another beat and lane mask, GF(2^8) and GF(2^10) in turn. The GF(2^10) packer
        # needs 1.25 bus words a beat at 128 and 32 bits, so its output has gaps while the
        # fork is stalled: a waiting beat then meets a fork that resumes with nothing behind it.
        for rnd, pi in enumerate(ROUND_PROFILES):
            prof = env.profiles[pi]
            count = (16 if boot else 32) if prof.m == 8 else (8 if boot else 24)
            kinds = ["cancel", "add"] * (count // 2)
            rng.shuffle(kinds)
            kinds[rng.randrange(2, count - 2)] = "unc"
            beat = rng.randrange(1, n_beats(prof, P) - 1)
            tag = 0x6A00 + 2 * rnd
            await run_case(f"EVERY by tag, middle beat, {prof.name()}, round {rnd}",
                           [(tag, pi, kinds, lambda c: True),
                            (tag + 1, pi, ["decoy"] * (4 if boot else 6), lambda c: False)],
                           {"lanes": pick_lanes(rng, prof, P, beat, t_lanes), "beat": beat,
                            "sym": sym_with(prof.m, False), "erase": False, "every": True,
                            "tag": tag})
        # EVERY, BY_INDEX, ERASE: GF(2^10), the last beat of one codeword.
        p1 = env.profiles[1]
        count_b = 8 if boot else 24
        k_b = rng.randrange(1, count_b - 1)
        beat_b = n_beats(p1, P) - 1
        await run_case("EVERY by index, erase, last beat, GF(2^10)",
                       [(0x6B00, 1, ["cancel_era" if c == k_b else "decoy"
                                     for c in range(count_b)], lambda c: c == k_b)],
                       {"lanes": pick_lanes(rng, p1, P, beat_b, t_lanes), "beat": beat_b,
                        "sym": sym_with(10, False), "erase": True, "every": True,
                        "index": k_b})
        # One-shot, BY_INDEX: the first beat with the front-pad lane in the mask.
        p0 = env.profiles[0]
        count_c = 12 if boot else 24
        k_c = rng.randrange(2, count_c - 1)
        lanes_c = pick_lanes(rng, p0, P, 0, t_lanes) | 1
        await run_case("one-shot by index, first beat",
                       [(0x6C00, 0, ["cancel" if c == k_c else "decoy"
                                     for c in range(count_c)], lambda c: c == k_c)],
                       {"lanes": lanes_c, "beat": 0, "sym": sym_with(8, True),
                        "erase": False, "every": False, "index": k_c})
        await env.regs.wr(R["ERS_R_PACE_CTRL"], 0)
        if errs:
            raise InjectStallError(f"{len(errs)} injection checks failed: " + "; ".join(errs))
        await self.finish()
        await normal_clocks(env)
