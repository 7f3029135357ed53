"""Read errors that end a job while its other read streams are still open, and an error on a
job's first beat while the job before it is still being framed (the error table of the
architecture: RRESP SLVERR/DECERR fails the job, no new traffic for it, its issued reads are
drained, the codeword cut short is finished with dummy beats; the packer's chapter: a beat
with an error response may be stored ahead of its job's start).
The memory takes AXI_MAX_RD read requests ahead, with random R stalls. On a random one-beat
profile (n <= P) written through the profile registers, where a cut codeword ends at once: a
decode job of many codewords with an erasure bitmap whose copy-0 read fails in one of its first
bursts, and a three-copy combine-and-decode job whose read of a random copy fails in one of its
first bursts. On the shipped GF(2^10) profile: a bitmap decode job whose bitmap read fails in
its first beat while its copy-0 bursts are outstanding; then, with the write channel mostly
stalled, a four-codeword decode job without a bitmap followed at once by a one-codeword bitmap
decode job whose first bitmap beat fails (taken while the first job is still being framed),
a correct job and an encode job. Each failed job completes once with the read-error status
naming the stream and the response; every other job completes with correct data and records;
the whole memory is checked at the end."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_BITMAP, RS_COPY, check_completed, read_areas
from env.stimulus import combine_job, decode_job, encode_job, stream_job, three_copies
from model.top_model import Profile, error_outcome, profile_commit_ok


def one_beat_profile(rng, p_lanes, t_max):
    while True:
        nk = rng.randint(2, min(2 * t_max, p_lanes - 1))
        n = rng.randint(nk + 1, p_lanes)
        prof = Profile(rng.randrange(2), n, n - nk, fcr=rng.randrange(1024),
                       punct=rng.randint(0, nk - 1) if rng.random() < 0.3 else 0)
        if profile_commit_ok(prof, t_max):
            return prof


@pyuvm.test()
class ErrStreamDrainTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        await self.bring_up()
        p_lanes = env.params["P"]
        short = one_beat_profile(rng, p_lanes, env.params["T_MAX"])
        if not await env.drv.set_profile(0, short):
            raise AssertionError(f"{short.name()} refused by the commit check")
        env.profiles[0] = short
        env.mem.set_read_queue(env.params["AXI_MAX_RD"])
        env.mem.set_stalls(prob=0.25, max_run=6, channels=("r",))
        burst = 16 * env.mem.nb
        count = 64
        resp = rng.choice([int(AxiResp.SLVERR), int(AxiResp.DECERR)])
        room = short.nk - short.punct
        rules = []

        def errs(prof, n):
            return [rng.randint(0, prof.t) for _ in range(n)]

        # Decode with a bitmap: copy 0 fails in its first or second burst.
        a = stream_job(env, 0, 0x300, 0, [rng.randint(0, room // 2) for _ in range(count)],
                       erasures=[rng.randint(0, room // 2) for _ in range(count)])
        lo, hi = read_areas(a)[0][1:]
        rules.append(env.mem.add_error("r", lo - lo % burst, hi, resp, ids=RS_COPY[0],
                                       beats=rng.choice(["first", "last"]),
                                       skip=rng.randint(0, 1)))
        a.outcomes = [error_outcome("r", RS_COPY[0], resp)]
        # Three-copy combine: one random copy fails early.
        cps = [three_copies(rng, short, 1, 0, 0) for _ in range(count)]
        b = combine_job(env, 0, 0x301, 0, cps)
        copy = rng.randrange(3)
        lo, hi = read_areas(b)[copy][1:]
        rules.append(env.mem.add_error("r", lo, hi, resp, ids=RS_COPY[copy],
                                       beats=rng.choice(["first", "last"]),
                                       skip=rng.randint(0, 1)))
        b.outcomes = [error_outcome("r", RS_COPY[copy], resp)]
        jobs = [a, b]
        await env.drv.submit(0, jobs)
        await env.drv.run_until_done([0])
        # Shipped GF(2^10) profile: a bitmap decode job whose bitmap fails in its first beat
        # while its copy-0 reads are outstanding.
        prof = env.profiles[1]
        env.mem.set_stalls(prob=0.1, max_run=4, channels=("r",))
        g = stream_job(env, 0, 0x302, 1, errs(prof, 8), erasures=errs(prof, 8))
        lo, hi = next((x, y) for sid, x, y in read_areas(g) if sid == RS_BITMAP)
        rules.append(env.mem.add_error("r", lo, hi, resp, ids=RS_BITMAP, beats="first"))
        g.outcomes = [error_outcome("r", RS_BITMAP, resp)]
        c = decode_job(env, 0, 0x303, 1, errs(prof, 4))
        d = stream_job(env, 0, 0x304, 1, errs(prof, 1), erasures=[2])
        lo, hi = next((x, y) for sid, x, y in read_areas(d) if sid == RS_BITMAP)
        rules.append(env.mem.add_error("r", lo, hi, resp, ids=RS_BITMAP, beats="first"))
        d.outcomes = [error_outcome("r", RS_BITMAP, resp)]
        e = stream_job(env, 0, 0x305, 1, errs(prof, 2), erasures=[1, 2])
        f = encode_job(env, 0, 0x306, 0, 4)
        await env.drv.submit(0, [g])
        await env.drv.run_until_done([0])
        # The write channel mostly stalled: the long job's codewords wait in the buffer, so its
        # framing is held while the next job's bitmap beats arrive.
        env.mem.set_stalls(prob=0.6, max_run=24, channels=("w", "b"))
        more = [c, d, e, f]
        await env.drv.submit(0, more)
        await self.finish()
        more = [g] + more
        jobs += more
        if any(r.hits != 1 for r in rules):
            raise AssertionError(f"error rules not hit once: {[r.hits for r in rules]}")
        check_completed(env, jobs, {0x300: a.outcomes[0].status, 0x301: b.outcomes[0].status,
                                    0x302: g.outcomes[0].status, 0x303: 0,
                                    0x304: d.outcomes[0].status, 0x305: 0, 0x306: 0})
