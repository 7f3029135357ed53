"""A write error in the middle of a long job of every kind that reads more than one stream
(the architecture's error table: BRESP SLVERR/DECERR fails the job, no new reads or writes for
it, issued reads drained, completion after the drain; other jobs never affected). The memory
answers every read 2 cycles after its AR and every write a fixed number of cycles after its
WLAST. Rounds, one after another, on queue 0, each beside a one-codeword decode job on queue 1:

  * a combine-and-decode job of 10 codewords, three copies, second data burst SLVERR;
  * a decode job of 10 codewords with an erasure bitmap, first record burst SLVERR;
  * a rebuild job of 10 codewords, second data burst SLVERR;
  * a decode job of 10 codewords whose last data burst is answered DECERR;
  * a decode job of 10 codewords whose second and third data bursts are answered SLVERR;

each round at B latencies 2 and 30 cycles. The failed job completes once, within the round's
cycle budget, with the write-error status of its first error (write flag 1, counts zero), its
output bytes each as before or the model's; no AR of its read streams comes later than
ERR_READ_ALLOWANCE cycles after the error's B handshake; its completion entry is issued after
the B response of every write burst of the job and the last R beat of every read of it. Every
other job is the model's to the byte."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.err_tools import (WC_DATA, WC_STATUS, check_completed, check_write_error_cut,
                           write_areas)
from env.stimulus import (combine_job, decode_job, decode_job_era, rebuild_job,
                          rebuild_positions)
from model.top_model import PKGC, error_outcome

CODEWORDS = 10


@pyuvm.test()
class WriteErrorKindsTest(ErsBaseTest):
    budget_cycles = 800_000
    round_budget = 30_000

    async def body(self):
        require_units(*REBUILD_UNITS)
        env = self.env
        rng = env.rng
        drv = env.drv
        q1 = 1
        await self.bring_up(queues=(0, q1))
        env.mem.set_read_latency(2)
        p0 = env.profiles[0]
        t = p0.t
        sl, de = int(AxiResp.SLVERR), int(AxiResp.DECERR)

        def comb(tag):
            cps = [[{s: rng.randrange(1, 1 << p0.m)} for s in rng.sample(range(p0.stored), 3)]
                   for _ in range(CODEWORDS)]
            return combine_job(env, 0, tag, 0, cps)

        def era(tag):
            cases = []
            for _ in range(CODEWORDS):
                pos = rng.sample(range(p0.stored), 2 * t)
                cases.append((pos[:t // 2], pos[t // 2:t // 2 + t]))
            return decode_job_era(env, 0, tag, 0, cases)

        def rbd(tag):
            return rebuild_job(env, 0, tag, 0, rebuild_positions(rng, p0, p0.nk),
                               [0] * CODEWORDS)

        def dec(tag):
            return decode_job(env, 0, tag, 0, [rng.randint(0, t) for _ in range(CODEWORDS)])

        # (name, job maker, channel, bursts passed, response, bursts failed, last burst)
        rounds = (
            ("combine, data burst 2", comb, WC_DATA, 1, sl, 1, False),
            ("erasure bitmap, record burst 1", era, WC_STATUS, 0, sl, 1, False),
            ("rebuild, data burst 2", rbd, WC_DATA, 1, sl, 1, False),
            ("decode, last data burst", dec, WC_DATA, 0, de, 1, True),
            ("decode, data bursts 2 and 3", dec, WC_DATA, 1, sl, 2, False),
        )
        errs = []
        done = []
        i = 0
        for blat in (2, 30):
            env.mem.set_write_latency(blat)
            for name, make, chan, skip, resp, count, last in rounds:
                tag = 0x300 + 0x10 * i
                i += 1
                job = make(tag)
                other = decode_job(env, q1, tag + 1, 0, [rng.randint(0, t)])
                lo, hi = next(a[1:] for a in write_areas(job) if a[0] == chan)
                if last:
                    lo = hi - 1
                env.mem.clear_errors()
                rule = env.mem.add_error("w", lo, hi, resp, ids=chan, skip=skip, count=count)
                job.outcomes = [error_outcome("w", chan, resp)]
                qm = drv.queues[0]
                cpl_addr = qm.cq_base + (qm.cq_head + len(qm.pending)) % qm.cq_size * \
                    PKGC["CPL_BYTES"]
                label = f"round '{name}', B latency {blat}"
                env.watchdog.arm(self.round_budget, f"{self.get_type_name()}: {label}")
                start = env.monitor.cycle
                await drv.submit(0, [job])
                await drv.submit(q1, [other])
                await drv.run_until_done()
                env.logger.info(f"{label}: {env.monitor.cycle - start} cycles")
                if rule.hits < 1:
                    errs.append(f"{label}: error rule not hit")
                errs += [f"{label}: {e}" for e in check_write_error_cut(env, job, cpl_addr)]
                done += [job, other]
        env.mem.clear_errors()
        env.mem.set_write_latency(None)
        await self.finish()
        check_completed(env, done)
        if errs:
            raise AssertionError(f"{len(errs)} mismatches: " + "; ".join(errs))
