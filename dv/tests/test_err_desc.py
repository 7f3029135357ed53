"""AXI read errors on the descriptor fetch stream: SLVERR on the beats of one descriptor of
queue 0 and DECERR on one of the last queue, in the middle of their jobs. A descriptor whose
fetch failed is accepted (the SQ head passes it) and completes once, in its place in the ring
order, with the read-error status, stream "descriptor", the response and tag 0 (its contents
are unknown), and moves no data; the descriptors fetched in the same burst and every other job
complete normally with correct data; the whole memory is checked at the end, and ERR_CAUSE.JOB
with IRQ_STATUS.ERROR are set."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_DESC, check_completed, check_err_cause
from env.regmap import R
from env.stimulus import decode_job, encode_job
from model.top_model import error_outcome


@pyuvm.test()
class DescErrorTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        t = env.profiles[0].t
        sl, de = int(AxiResp.SLVERR), int(AxiResp.DECERR)
        jobs = {0: [], q1: []}
        for i in range(6):
            jobs[0].append(decode_job(env, 0, 0x120 + i, 0, [rng.randint(0, t)] * 2) if i % 2
                           else encode_job(env, 0, 0x120 + i, 0, 1))
        for i in range(5):
            jobs[q1].append(decode_job(env, q1, 0x220 + i, 0, [rng.randint(0, t)]))
        rules = []
        for q, idx, resp in ((0, 2, sl), (q1, 3, de)):
            qm = env.drv.queues[q]
            lo = qm.desc_addr((qm.sq_tail + idx) % qm.sq_size)
            rules.append(env.mem.add_error("r", lo, lo + 32, resp, ids=RS_DESC, beats="range"))
            jobs[q][idx].outcomes = [error_outcome("r", RS_DESC, resp, tag=0)]
        await env.drv.submit(0, jobs[0])
        await env.drv.submit(q1, jobs[q1])
        await self.finish()
        if any(r.hits != 1 for r in rules):
            raise AssertionError(f"error rules not hit once: {[r.hits for r in rules]}")
        check_completed(env, jobs[0] + jobs[q1])
        await check_err_cause(env, R["ERS_ERR_JOB"], "after descriptor fetch errors")
