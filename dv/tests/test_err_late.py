"""AXI errors late in multi-codeword jobs (the error table of the architecture; the data mover's
"Failed jobs"): on two queues, decode, bitmap-decode, combine and encode jobs of three to six
codewords (six to twelve at 16 symbols a cycle), each job drawn with one error kind or none: SLVERR
or DECERR on the last data burst, on the data burst that starts the last codeword, on the
status-record burst that holds the last record, on the read beat that holds the last byte of copy
0, of copy 1 (combine) or of the bitmap, or on an encode job's last data burst. The error then
comes when most of the job has gone through: earlier codewords' data and status records are written
or on their way through the write channels (a burst queued behind a stalled AW), so the write
engine must cut the command in whatever state its channels are (issued bursts completed with zero
strobes, beats written but not issued taken back, a closing marker). Every job completes once in its
queue's order with the outcome the model derives from the errors the memory gave (the error's
status, response, stream and write flag, zero counts; the failed job's bytes each as before or as
the model says); jobs without an error are correct to the byte, and the whole memory image is
checked at the end (no taken-back beat reaches memory). Random stalls on every channel, with runs
long enough to hold AW while B responses come back (AW up to 64 cycles)."""

import random

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.axi_mem import pause_pattern
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import (RS_BITMAP, RS_COPY, WC_DATA, WC_STATUS, attach_error_prediction,
                           check_completed, check_err_cause, read_areas, write_areas)
from env.regmap import R
from env.stimulus import encode_job, stream_job
from model.top_model import CPL_OK

KINDS = ("none", "data_last", "data_cw", "status_last", "copy0_last", "copy1_last",
         "bitmap_last", "enc_last")


@pyuvm.test()
class LateErrorTest(ErsBaseTest):
    budget_cycles = 2_000_000
    jobs_per_queue = 6

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        queues = (0, nq - 1)
        await self.bring_up(queues=queues, sq_size=16, cq_size=16)
        env.mem.set_stalls(prob=0.04, max_run=24)
        # AW held for longer runs: a burst queued behind them sees its job fail meanwhile.
        env.mem.ram.write_if.aw_channel.set_pause_generator(
            pause_pattern(random.Random(env.seed ^ 0xA3), 0.03, 64))
        prof = env.profiles[0]
        # At 16 symbols a cycle the pipeline holds more codewords behind the last read: longer
        # jobs, so that earlier codewords' records are out when the last one's read fails.
        n_max = 6 if env.params["P"] < 16 else 12
        jobs = {q: [] for q in queues}
        rules = []
        # Every kind at least once over the two queues, the rest drawn at random with the
        # write-side kinds (the channels' cut states) twice as likely.
        pool = KINDS + ("data_last", "data_cw", "status_last", "enc_last")
        kinds = list(KINDS[1:]) + [rng.choice(pool) for _ in
                                   range(len(queues) * self.jobs_per_queue - len(KINDS) + 1)]
        rng.shuffle(kinds)
        for i, kind in enumerate(kinds):
            q = queues[i % len(queues)]
            tag = (q << 8) | (0x40 + i)
            n = rng.randint(n_max // 2, n_max)
            resp = rng.choice((int(AxiResp.SLVERR), int(AxiResp.DECERR)))
            if kind == "enc_last":
                job = encode_job(env, q, tag, 0, n)
            else:
                copies = 2 if kind == "copy1_last" else rng.choice((1, 1, 2))
                era = ([rng.randint(0, 2) for _ in range(n)]
                       if kind == "bitmap_last" or rng.random() < 0.3 else None)
                errs = [rng.randint(0, prof.t // 2) for _ in range(n)]
                job = stream_job(env, q, tag, 0, errs, copies=copies, erasures=era)
            job.kind = kind
            reads = {sid: (lo, hi) for sid, lo, hi in read_areas(job)}
            writes = {cid: (lo, hi) for cid, lo, hi in write_areas(job)}
            if kind in ("data_last", "enc_last"):
                hi = writes[WC_DATA][1]
                rules.append(env.mem.add_error("w", hi - 1, hi, resp, ids=WC_DATA))
            elif kind == "data_cw":
                lo = writes[WC_DATA][0] + (n - 1) * prof.cw_bytes
                rules.append(env.mem.add_error("w", lo, lo + 1, resp, ids=WC_DATA))
            elif kind == "status_last":
                hi = writes[WC_STATUS][1]
                rules.append(env.mem.add_error("w", hi - 1, hi, resp, ids=WC_STATUS))
            elif kind != "none":
                sid = {"copy0_last": RS_COPY[0], "copy1_last": RS_COPY[1],
                       "bitmap_last": RS_BITMAP}[kind]
                hi = reads[sid][1]
                rules.append(env.mem.add_error("r", hi - 1, hi, resp, ids=sid))
            jobs[q].append(job)
        attach_error_prediction(env, jobs)
        for q in queues:
            await env.drv.submit(q, jobs[q])
        await self.finish()
        every = [j for q in queues for j in jobs[q]]
        check_completed(env, every)
        missed = [r for r in rules if r.hits != 1]
        if missed:
            raise AssertionError(f"{len(missed)} of {len(rules)} error rules not hit exactly "
                                 f"once: {[(hex(r.lo), r.ids, r.hits) for r in missed]}")
        wrong = [f"0x{j.tag:04x} ({j.kind}): status {j.cpl.status}" for j in every
                 if (j.kind == "none") != (j.cpl.status == CPL_OK)]
        if wrong:
            raise AssertionError("jobs whose status does not follow their error: "
                                 + "; ".join(wrong))
        env.logger.info("kinds: " + ", ".join(f"0x{j.tag:04x} {j.kind} -> {j.cpl.status}"
                                              for j in every))
        await check_err_cause(env, R["ERS_ERR_JOB"], "after late errors")
