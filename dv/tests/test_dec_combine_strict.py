"""Combine-and-decode under the strict vote (descriptor flag "strict") and the majority vote,
from the memory formats chapter (descriptor) and the read combiner's chapter (vote): with the
flag set every symbol on which the copies do not all agree is an erasure, the voted symbol still
the majority one where two of three agree (copy 0's where no two agree); with it clear a symbol
wrong in one copy of three is outvoted and two copies agreeing on a wrong symbol give that
symbol (an error for the decoder). With two copies both votes make every disagreement an
erasure.

The same disagreement plans run as a strict and a majority three-copy job (profile 0 and the
GF(2^10) profile 1, with and without an erasure bitmap), so that the two votes give different
erasure sets and different outcomes: symbols outvoted in copy 0 or in another copy, two copies
agreeing on a wrong symbol (with copy 0 right, so the majority symbol is not copy 0's), no two
agreeing, and errors common to every copy; codewords that strict voting pushes past n-k
erasures (and past the record's saturating count), exactly to 2v+e = n-k and to n-k+1, that
only strict voting corrects (t+1 symbols where two copies agree on a wrong value), and ones
where both votes correct with different error and erasure counts. Two-copy jobs under both
votes; one-codeword strict and majority jobs back to back; decode (with and without a bitmap)
and encode jobs with the flag set, whose results must not change (the flag is ignored for
them). The jobs are spread over several queues (four, two in boot), submitted at once, with
read bursts returned out of order between IDs and random stalls. The scoreboard checks every
destination byte, status record and completion entry against the model; the monitor's decision
counters (codewords, corrected symbols, ERASURES, uncorrectables by reason, histogram) over a
snapshot period around the traffic equal the model's."""

import itertools

import pyuvm

from env.axi_reorder import ReorderReads
from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.stimulus import combine_job, decode_job, decode_job_era, encode_job, errata, two_copies
from model.dbg_model import CounterModel
from model.top_model import ERA_COUNT_MAX


class StrictVoteError(AssertionError):
    pass


KINDS = ("one0", "one", "two", "two0", "split", "common")


def vote_plan(rng, prof, keep=(), **counts):
    """Changes of three copies from the transmitted codeword, at distinct random stored
    positions outside `keep`: one0 = wrong in copy 0 only, one = wrong in copy 1 or 2 only,
    two = the same wrong value in copies 1 and 2 (copy 0 right), two0 = the same wrong value in
    copy 0 and one other copy, split = no two copies agree (one of them may be right), common =
    the same wrong value in every copy. Returns ([3 dicts {position: XOR value}], {kind:
    positions})."""
    bad = set(counts) - set(KINDS)
    if bad:
        raise ValueError(f"unknown kinds {bad}")
    m = prof.m
    free = [s for s in range(prof.stored) if s not in set(keep)]
    pos = rng.sample(free, sum(counts.values()))
    cps = [{}, {}, {}]
    where = {}
    i = 0
    for kind in KINDS:
        where[kind] = pos[i:i + counts.get(kind, 0)]
        i += counts.get(kind, 0)
    for s in where["one0"]:
        cps[0][s] = rng.randrange(1, 1 << m)
    for s in where["one"]:
        cps[rng.choice((1, 2))][s] = rng.randrange(1, 1 << m)
    for s in where["two"]:
        cps[1][s] = cps[2][s] = rng.randrange(1, 1 << m)
    for s in where["two0"]:
        cps[0][s] = cps[rng.choice((1, 2))][s] = rng.randrange(1, 1 << m)
    for s in where["split"]:
        for c, x in enumerate(rng.sample(range(1 << m), 3)):
            if x:
                cps[c][s] = x
    for s in where["common"]:
        x = rng.randrange(1, 1 << m)
        for c in range(3):
            cps[c][s] = x
    return cps, where


def three_copy_plans(rng, prof):
    """The codewords of a three-copy job (n-k and t of the profile): (name, counts)."""
    nk, t = prof.nk, prof.t
    return [
        # majority: 2 erasures; strict: n-k+1 erasures, overflow (written back as voted)
        ("strict overflow", dict(one0=nk - 1, split=2)),
        # majority: t+1 errors, uncorrectable; strict: t+1 erasures, corrected
        ("strict corrects", dict(two=t + 1)),
        # both correct: majority v=2 e=1; strict v=1 e=n-k-2 (2v+e = n-k)
        ("counts differ", dict(one0=nk // 2 - 2, one=nk // 2 - 2, two=1, split=1, common=1)),
        # strict: 2v+e = n-k exactly; majority: one error
        ("strict 2v+e=n-k", dict(one=nk - 2, common=1)),
        # strict: 2v+e = n-k+1; majority: one error
        ("strict 2v+e=n-k+1", dict(one0=nk - 1, common=1)),
        # strict: n-k erasures only; majority: clean
        ("strict e=n-k", dict(one0=nk // 2, one=nk - nk // 2)),
        # majority: 2v+e = 2t with v = t-1; strict: t+1 erasures
        ("two0 and split", dict(two0=t - 1, split=2)),
        # strict: 100 erasures (the record's count saturates); majority: clean
        ("strict saturates", dict(one0=60, one=40)),
        # every copy agrees: t common errors under both votes
        ("common errors", dict(common=t)),
        # no two agree at n-k+1 symbols: overflow under both votes
        ("split overflow", dict(split=nk + 1)),
    ]


@pyuvm.test()
class DecCombineStrictTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        queues = list(range(min(nq, 4)))
        reorder = ReorderReads(env.mem, env.dut.core_clk, env.clk.core_ps, env.seed ^ 0x57C,
                               max_latency=40)
        await self.bring_up(queues=queues, sq_size=16, cq_size=16)
        mon = MonitorAccess(env)
        env.mem.set_stalls(prob=0.1, max_run=3, channels=("r", "w", "aw", "b"))
        p0, p1 = env.profiles[0], env.profiles[1]
        nk, t = p0.nk, p0.t
        tag = iter(range(0x5700, 0x5800))
        # Jobs go to the queues in turn, so each queue's jobs run back to back while the
        # queues interleave.
        turn = itertools.cycle(queues)
        order = []
        pairs = []  # (strict job, majority job, codeword names)

        def add(job):
            order.append(job)
            return job

        def pair(prof_idx, plans, bitmap_of=None):
            """A strict and a majority job of the same plans (the same changes, their own
            messages), on consecutive queues, the strict one first in every other pair."""
            prof = env.profiles[prof_idx]
            copies, names, bitmaps = [], [], []
            for name, counts in plans:
                cps, where = vote_plan(rng, prof, **counts)
                copies.append(cps)
                names.append(name)
                if bitmap_of is not None:
                    bitmaps.append(bitmap_of(prof, where))
            bm = bitmaps if bitmap_of is not None else None
            votes = (True, False) if len(pairs) % 2 == 0 else (False, True)
            built = {v: add(combine_job(env, next(turn), next(tag), prof_idx, copies, bm,
                                        strict=v)) for v in votes}
            pairs.append((built[True], built[False], names))

        def bitmap_of(prof, where):
            """Flags on two outvoted symbols of copy 1 or 2 and one of copy 0 (a strict
            erasure counted once) and on two symbols where the copies agree."""
            taken = set().union(*where.values())
            clean = [s for s in range(prof.stored) if s not in taken]
            return sorted(where["one"][:2] + where["one0"][:1] + rng.sample(clean, 2))

        # Profile 0 and the GF(2^10) profile 1, three copies, no bitmap.
        pair(0, three_copy_plans(rng, p0))
        # Decode and encode jobs with the flag set: it is ignored for them.
        flagged = [add(decode_job(env, next(turn), next(tag), 0, [t, 1, t + 1])),
                   add(encode_job(env, next(turn), next(tag), 0, 2))]
        pair(1, three_copy_plans(rng, p1)[:7])
        # Two copies: the votes are the same, the flag must change nothing.
        two = [two_copies(rng, p0, nk, 0), two_copies(rng, p0, nk - 2, 1),
               two_copies(rng, p0, 2, t - 1), two_copies(rng, p0, nk + 1, 0)]
        two_s = add(combine_job(env, next(turn), next(tag), 0, two, strict=True))
        two_m = add(combine_job(env, next(turn), next(tag), 0, two, strict=False))
        # Profile 0 with a bitmap (ORed with the disagreements).
        pair(0, [("bitmap strict e=n-k", dict(one0=2, one=nk - 5)),
                 ("bitmap strict overflow", dict(one0=2, one=nk - 4)),
                 ("bitmap both correct", dict(one=2, two=1, split=1))], bitmap_of)
        flagged += [add(decode_job_era(env, next(turn), next(tag), 0,
                                       [errata(rng, p0, 1, nk - 2), errata(rng, p0, 0, nk + 1),
                                        errata(rng, p0, t - 1, 2)])),
                    add(encode_job(env, next(turn), next(tag), 1, 1))]
        add(combine_job(env, next(turn), next(tag), 1,
                        [two_copies(rng, p1, p1.nk - 1, 0), two_copies(rng, p1, 1, p1.t - 1)],
                        strict=True))
        # One-codeword strict and majority jobs back to back.
        for name, counts in (("strict overflow", dict(one0=nk - 1, split=2)),
                             ("strict corrects", dict(two=t + 1)),
                             ("counts differ", dict(one=2, two=1, common=1))):
            pair(0, [(name, counts)])
        for j in flagged:
            j.desc.strict = True
        self.check_plans(pairs, two_s, two_m)

        per_q = {q: [j for j in order if j.queue == q] for q in queues}
        for q in queues:
            for j in per_q[q]:
                env.logger.info(f"queue {q} job 0x{j.tag:04x} {j.prof.name()} opcode "
                                f"{j.desc.opcode} copies {j.desc.copies} strict "
                                f"{int(j.desc.strict)}: (v, e, ok, reason) "
                                f"{[(r.n_err, r.n_era, r.ok, r.reason) for r in j.results]}")

        model = CounterModel(env.params["T_MAX"])
        for j in order:
            model.add_job(j)
        names = ("CW_DECODED", "CW_ENCODED", "CW_DISCARDED", "SYM_CORRECTED", "ERASURES",
                 "UNC_ERASURE_OVF", "UNC_DEGREE_FAIL", "UNC_ROOT_COUNT") + tuple(
                     model.hist_names())
        await mon.snap()
        for q in queues:
            await env.drv.submit(q, per_q[q])
        await self.finish()
        await mon.snap()
        got = await mon.read_counters(list(names))
        want = model.expected(names)
        env.logger.info(f"counters: {got}")
        errs = [f"{n} = {got[n]}, model {want[n]}" for n in names if got[n] != want[n]]
        if errs:
            raise StrictVoteError("monitor counters: " + "; ".join(errs))
        env.logger.info(f"{reorder.reordered} read bursts returned ahead of an older one")
        if reorder.reordered == 0:
            raise AssertionError("no read burst was returned out of order")

    @staticmethod
    def check_plans(pairs, two_s, two_m):
        """The stimulus does what it claims, under the model (a decision depends on the
        pattern of changes only, not on the message): a strict job has more erasures than
        its majority twin in every codeword with a symbol outvoted or two copies agreeing,
        the outcomes differ in both directions, the saturating erasure count is reached, and
        the two-copy jobs get the same records under both votes."""
        errs = []
        only_strict_fails = only_strict_corrects = counts_differ = saturated = 0
        for s, m, names in pairs:
            for c, name in enumerate(names):
                rs, rm = s.results[c], m.results[c]
                if name in ("common errors", "split overflow"):
                    if s.records[c] != m.records[c]:
                        errs.append(f"job 0x{s.tag:04x} codeword {c} ({name}): votes differ")
                    continue
                if rs.n_era <= rm.n_era:
                    errs.append(f"job 0x{s.tag:04x} codeword {c} ({name}): strict {rs.n_era} "
                                f"erasures, majority {rm.n_era}")
                only_strict_fails += rm.ok and not rs.ok
                only_strict_corrects += rs.ok and not rm.ok
                counts_differ += rs.ok and rm.ok and rs.n_err != rm.n_err
                saturated += s.records[c].n_erasures == ERA_COUNT_MAX
        if not (only_strict_fails and only_strict_corrects and counts_differ and saturated):
            errs.append(f"outcomes: {only_strict_fails} fail only strict, "
                        f"{only_strict_corrects} corrected only strict, {counts_differ} "
                        f"corrected by both with other counts, {saturated} saturated")
        if two_s.records != two_m.records:
            errs.append("two-copy jobs: records differ between the votes")
        if errs:
            raise StrictVoteError("stimulus: " + "; ".join(errs))
