"""Random errors: many jobs of every opcode (encode, decode, decode with an erasure bitmap,
combine-and-decode of two and three copies, descriptors that fail their checks) over several
queues, with random memory latency and backpressure, random SLVERR and DECERR responses on
random bursts of every read stream and of the data and status-record write channels, and random
queue aborts (each followed by a re-enable once ABORT_DONE is seen). The model predicts every
completion from the errors the memory gave and the aborts: a job whose traffic got no error
and that no abort caught completes OK with every byte checked; one that got errors completes
with one of them (stream, response, write flag), or as aborted if an abort caught it; a
descriptor whose fetch failed completes with tag 0. Every accepted descriptor gets exactly one
completion, in order per queue, and the whole memory image is checked at the end."""

import cocotb
import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import (RS_BITMAP, RS_COPY, RS_DESC, WC_DATA, WC_STATUS, abort_queue,
                           attach_error_prediction, check_completed, mark_abort_window,
                           reenable_queue)
from env.stimulus import encode_job, stream_job
from model.top_model import CPL_OK, OP_DECODE, PKGC, Descriptor, JobExpect


@pyuvm.test()
class ErrorRandomTest(ErsBaseTest):
    budget_cycles = 3_000_000
    jobs_per_queue = 10
    aborts = 2

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        queues = list(range(min(nq, 3)))
        await self.bring_up(queues=queues, sq_size=32, cq_size=32)
        env.mem.set_stalls(prob=0.15, max_run=5)
        seed = env.seed
        env.mem.add_random_errors("r", 0.03, seed ^ 1,
                                  ids=(RS_DESC, RS_BITMAP) + RS_COPY)
        env.mem.add_random_errors("w", 0.04, seed ^ 2, ids=(WC_DATA, WC_STATUS))
        jobs = {q: [] for q in queues}
        for q in queues:
            for i in range(self.jobs_per_queue):
                tag = (q << 8) | i
                pidx = rng.choice((0, 0, 1))
                prof = env.profiles[pidx]
                n = rng.randint(1, 3)
                kind = rng.choice(("enc", "dec", "bmp", "c2", "c3", "bad"))
                if kind == "enc":
                    job = encode_job(env, q, tag, pidx, n)
                elif kind == "bad":
                    dst = env.memmap.data(64, f"job 0x{tag:04x} bad descriptor")
                    status, desc = rng.choice((
                        (PKGC["CPL_BAD_OPCODE"], Descriptor(0, pidx, 1, tag, src0=dst, dst=dst)),
                        (PKGC["CPL_BAD_COUNT"], Descriptor(OP_DECODE, pidx, 0, tag, src0=dst,
                                                           dst=dst))))
                    job = JobExpect(queue=q, tag=tag, desc=desc, prof=prof, status=status)
                    job.src = job.dst = dst
                else:
                    errs = [rng.randint(0, prof.t) for _ in range(n)]
                    era = [rng.randint(0, 2) for _ in range(n)] if kind == "bmp" else None
                    copies = {"dec": 1, "bmp": 1, "c2": 2, "c3": 3}[kind]
                    job = stream_job(env, q, tag, pidx, errs, copies=copies, erasures=era)
                jobs[q].append(job)
        attach_error_prediction(env, jobs)
        for q in queues:
            await drv.submit(q, jobs[q])

        async def aborter():
            for _ in range(self.aborts):
                await env.clk.core_cycles(rng.randint(300, 3000))
                q = rng.choice(queues)
                if not drv.queues[q].pending:
                    continue
                mark_abort_window(env, q)
                await abort_queue(env, q)
                for job in drv.queues[q].pending:  # not fetched: they run after the re-enable
                    job.abort_window = False
                    job.outcomes = None
                await reenable_queue(env, q)
                self.aborted.append(q)

        self.aborted = []
        task = cocotb.start_soon(aborter())
        await drv.run_until_done()
        await task
        await self.finish()
        every = [j for q in queues for j in jobs[q]]
        check_completed(env, every)
        counts = {}
        for j in every:
            counts[j.cpl.status] = counts.get(j.cpl.status, 0) + 1
        env.logger.info(f"completions by status {counts}; {len(env.mem.errors_given)} error "
                        f"responses given; queues aborted {self.aborted}")
        if not env.mem.errors_given or counts.get(CPL_OK, 0) == 0:
            raise AssertionError(f"the random set-up gave no error or no OK job: {counts}")
