"""Bad position lists (Architecture, "Rebuild path", descriptor errors; completion status
BAD_LIST, 9), each kind in its own job between good jobs of the same queue:
  * at dispatch, with no data traffic (no R beat of the list or the source, no W beat of the
    destination): n_list > n-k, n_list = 63 (the field's largest value), n_list + p > n-k with
    n_list <= n-k on a punctured profile, an odd list address;
  * after the list is read (the job fails like a job with a read error; the rebuild unit
    reports it before any decision, so no codeword or record of the job is written): an entry
    equal to n, an entry above n with bits 15:10 zero (1023), an entry with bits 15:10 set over
    a valid position (bit 10, bit 15), a punctured position (p-1 and 0, below p), a position
    listed twice (apart and adjacent), the bad entry first, in the middle or last, in jobs of
    one and of several codewords, on GF(2^8) and GF(2^10).
Each bad job completes once, in order, with BAD_LIST and zero counts; every good rebuild and
decode job before and after it completes with the model's data and records; the whole memory
is checked at the end. Profiles: the shipped GF(2^8) profile 0 and a punctured GF(2^10)
RS(600,593) p = 3 fcr = 5 written through the registers (enterprise profile 2, boot profile
1)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.err_tools import RS_BITMAP, check_completed, read_areas, write_areas
from env.stimulus import decode_job, describe_rebuild, rebuild_job, rebuild_positions
from model.top_model import CPL_BAD_LIST, CPL_OK, OP_REBUILD, Profile


@pyuvm.test()
class RbdBadListTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        rng = env.rng
        await self.bring_up()
        pidx = 2 if env.params["N_PROFILES"] > 2 else 1
        pprof = Profile(1, 600, 593, fcr=5, punct=3)
        if not await env.drv.set_profile(pidx, pprof):
            raise AssertionError(f"{pprof.name()} refused by the commit check")
        env.profiles[pidx] = pprof
        env.mem.set_stalls(prob=0.1, max_run=4)
        p0 = env.profiles[0]
        tag = iter(range(0x5600, 0x5700))
        jobs, bad_dispatch, bad_entries = [], [], []

        def good(idx):
            prof = env.profiles[idx]
            jobs.append(rebuild_job(env, 0, next(tag), idx,
                                    rebuild_positions(rng, prof, rng.randint(1, prof.nk -
                                                                             prof.punct)),
                                    [0, rng.randint(0, 1)]))

        def bad(idx, entries, count=1, misalign=None, kind=bad_entries):
            prof = env.profiles[idx]
            valid = [x for x in entries if prof.punct <= x < prof.n]
            job = rebuild_job(env, 0, next(tag), idx, valid if len(set(valid)) == len(valid)
                              and len(valid) + prof.punct <= prof.nk else [], [0] * count,
                              entries=entries, list_misalign=misalign)
            jobs.append(job)
            kind.append(job)
            good(idx)

        def some(prof, k, avoid=()):
            pool = rebuild_positions(rng, prof, k + len(avoid))
            return [x for x in pool if x not in avoid][:k]

        good(0)
        # dispatch: too many entries, the field's largest count, odd address
        bad(0, some(p0, p0.nk + 1), 2, kind=bad_dispatch)
        jobs.append(decode_job(env, 0, next(tag), 0, [1, 0]))
        bad(0, some(p0, 63), 1, kind=bad_dispatch)
        bad(0, some(p0, 2), 2, misalign=2 * rng.randrange(32) + 1, kind=bad_dispatch)
        bad(pidx, some(pprof, pprof.nk - pprof.punct + 1), 1, kind=bad_dispatch)
        # after the list read: out of range and repeated
        bad(0, some(p0, 3) + [p0.n], 3)  # n, last
        a = some(p0, 2)
        bad(0, [a[0], 1023, a[1]], 1)  # above n, middle
        bad(0, [0x0400 | 17] + some(p0, 2, avoid=(17,)), 2)  # bit 10 over position 17, first
        bad(0, some(p0, 2, avoid=(5,)) + [0x8000 | 5], 1)  # bit 15 over position 5, last
        rep = some(p0, 4)
        bad(0, rep + [rep[1]], 3)  # repeated, apart
        rep = some(p0, 3)
        bad(0, [rep[0], rep[0]] + rep[1:], 1)  # repeated, adjacent
        bad(pidx, some(pprof, 2) + [pprof.punct - 1], 2)  # a punctured position
        bad(pidx, [0] + some(pprof, 1), 1)
        bad(pidx, some(pprof, 1) + [pprof.n] + some(pprof, 1), 2)  # n in GF(2^10)
        bad(pidx, [1023], 1)
        rep = some(pprof, 3)
        bad(pidx, rep + [rep[2]], 3)
        jobs.append(decode_job(env, 0, next(tag), 0, [0]))
        for j in jobs:
            if j.desc.opcode == OP_REBUILD:
                env.logger.info(describe_rebuild(j))
        for j in bad_dispatch + bad_entries:
            if j.status != CPL_BAD_LIST:
                raise AssertionError(f"job 0x{j.tag:04x}: the model does not find the bad "
                                     f"list {j.entries}")
        t0 = env.monitor.cycle
        require_units(*REBUILD_UNITS)
        await self.run_jobs(0, jobs)
        await self.finish()
        check_completed(env, jobs, {j.tag: (CPL_BAD_LIST if j in bad_dispatch + bad_entries
                                            else CPL_OK) for j in jobs})
        # A list that fails the dispatch check moves no data.
        mon = env.monitor
        errs = []
        for j in bad_dispatch:
            for sid, lo, hi in read_areas(j):
                if any(b.id == sid and b.cycle >= t0 and b.lo < hi and b.hi > lo
                       for b in mon.r):
                    errs.append(f"job 0x{j.tag:04x}: stream {sid} read at 0x{lo:x}")
            for ch, lo, hi in write_areas(j):
                if any(b.id == ch and b.cycle >= t0 and b.lo < hi and b.hi > lo
                       for b in mon.w):
                    errs.append(f"job 0x{j.tag:04x}: channel {ch} written at 0x{lo:x}")
        # A list found bad after its read was read.
        for j in bad_entries:
            sid, lo, hi = next(a for a in read_areas(j) if a[0] == RS_BITMAP)
            if not any(b.id == sid and b.cycle >= t0 and b.lo < hi and b.hi > lo
                       for b in mon.r):
                errs.append(f"job 0x{j.tag:04x}: its position list was never read")
        if errs:
            raise AssertionError("; ".join(errs))
