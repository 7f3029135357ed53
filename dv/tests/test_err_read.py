"""AXI read errors on the data read streams (the error table of the architecture: RRESP
SLVERR/DECERR fails the job, records the response and the stream, no new traffic for it): on
two queues, a decode job with an erasure bitmap gets SLVERR on its second copy-0 burst, another
decode job DECERR on its bitmap and an encode job DECERR on its first source burst. Each of the
three completes once with the read-error status naming the stream and the response; every other
job, before and after them in the same queue and on the other queue, completes with correct data
and records; the failed jobs' output bytes are each as before or as the model says; the whole
memory is checked at the end, and ERR_CAUSE.JOB with IRQ_STATUS.ERROR are set."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_BITMAP, RS_COPY, check_completed, check_err_cause, read_areas
from env.regmap import R
from env.stimulus import decode_job, encode_job, stream_job
from model.top_model import error_outcome


@pyuvm.test()
class ReadErrorTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        env.mem.set_stalls(prob=0.1, max_run=3)
        t = env.profiles[0].t
        sl, de = int(AxiResp.SLVERR), int(AxiResp.DECERR)

        def errs(n):
            return [rng.randint(0, t // 2) for _ in range(n)]

        a = decode_job(env, 0, 0x100, 0, errs(3))
        b = stream_job(env, 0, 0x101, 0, errs(4), erasures=[1, 0, 2, 1])
        c = encode_job(env, 0, 0x102, 0, 2)
        d = stream_job(env, 0, 0x103, 0, errs(3), erasures=[0, 1, 1])
        e = decode_job(env, 0, 0x104, 0, errs(2))
        f = decode_job(env, q1, 0x200, 0, errs(3))
        g = encode_job(env, q1, 0x201, 0, 3)
        h = encode_job(env, q1, 0x202, 1, 1)
        rules = []
        lo, hi = read_areas(b)[0][1:]
        rules.append(env.mem.add_error("r", lo, hi, sl, ids=RS_COPY[0], beats="first", skip=1))
        b.outcomes = [error_outcome("r", RS_COPY[0], sl)]
        lo, hi = next((x, y) for s, x, y in read_areas(d) if s == RS_BITMAP)
        rules.append(env.mem.add_error("r", lo, hi, de, ids=RS_BITMAP, beats="all"))
        d.outcomes = [error_outcome("r", RS_BITMAP, de)]
        lo, hi = read_areas(g)[0][1:]
        rules.append(env.mem.add_error("r", lo, hi, de, ids=RS_COPY[0], beats="last"))
        g.outcomes = [error_outcome("r", RS_COPY[0], de)]
        await env.drv.submit(0, [a, b, c, d, e])
        await env.drv.submit(q1, [f, g, h])
        await self.finish()
        if any(r.hits != 1 for r in rules):
            raise AssertionError(f"error rules not hit once: {[r.hits for r in rules]}")
        check_completed(env, [a, b, c, d, e, f, g, h], {
            0x100: 0, 0x101: b.outcomes[0].status, 0x102: 0, 0x103: d.outcomes[0].status,
            0x104: 0, 0x200: 0, 0x201: g.outcomes[0].status, 0x202: 0})
        await check_err_cause(env, R["ERS_ERR_JOB"], "after read errors")
