"""AXI write errors on the data and status-record channels (the error table of the
architecture: BRESP SLVERR/DECERR fails the job with a write-error status, the channel and the
write flag recorded): on two queues, a decode job gets SLVERR on its second data burst, another
decode job DECERR on its status-record write and an encode job DECERR on its first data burst.
Each completes once, after its B responses, with the write-error status naming the channel and
the response; every other job in both queues completes with correct data and records; the
failed jobs' output bytes are each as before or as the model says; the whole memory is checked
at the end, and ERR_CAUSE.JOB with IRQ_STATUS.ERROR are set."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import WC_DATA, WC_STATUS, check_completed, check_err_cause, write_areas
from env.regmap import R
from env.stimulus import decode_job, encode_job
from model.top_model import error_outcome


@pyuvm.test()
class WriteErrorTest(ErsBaseTest):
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

        a = decode_job(env, 0, 0x110, 0, errs(2))
        b = decode_job(env, 0, 0x111, 0, errs(4))
        c = encode_job(env, 0, 0x112, 0, 2)
        d = decode_job(env, 0, 0x113, 0, errs(3))
        e = decode_job(env, 0, 0x114, 0, errs(2))
        f = decode_job(env, q1, 0x210, 0, errs(3))
        g = encode_job(env, q1, 0x211, 0, 3)
        h = decode_job(env, q1, 0x212, 1, errs(1))
        rules = []
        lo, hi = write_areas(b)[0][1:]
        rules.append(env.mem.add_error("w", lo, hi, sl, ids=WC_DATA, skip=1))
        b.outcomes = [error_outcome("w", WC_DATA, sl)]
        lo, hi = write_areas(d)[1][1:]
        rules.append(env.mem.add_error("w", lo, hi, de, ids=WC_STATUS))
        d.outcomes = [error_outcome("w", WC_STATUS, de)]
        lo, hi = write_areas(g)[0][1:]
        rules.append(env.mem.add_error("w", lo, hi, de, ids=WC_DATA))
        g.outcomes = [error_outcome("w", WC_DATA, de)]
        await env.drv.submit(0, [a, b, c, d, e])
        await env.drv.submit(q1, [f, g, h])
        await self.finish()
        if any(r.hits != 1 for r in rules):
            raise AssertionError(f"error rules not hit once: {[r.hits for r in rules]}")
        check_completed(env, [a, b, c, d, e, f, g, h])
        await check_err_cause(env, R["ERS_ERR_JOB"], "after write errors")
