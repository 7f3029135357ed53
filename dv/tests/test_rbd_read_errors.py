"""AXI read errors of rebuild jobs (Architecture, "Rebuild path" and the error table): on two
queues, a rebuild job gets SLVERR on its position list read (a read error of the bitmap
stream: status READ_ERROR, stream 1, response SLVERR), another DECERR on its list, a third
SLVERR on its second codeword burst (stream copy 0) and a fourth SLVERR on its last codeword
burst. Each completes once with the read-error status naming the stream and the response;
the other jobs, rebuild and decode, before and after them in the same queue and on the other
queue, complete with the model's data and records; the failed jobs' output bytes are each as
before or as the model says; ERR_CAUSE.JOB with IRQ_STATUS.ERROR are set; the whole memory is
checked at the end."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units
from env.err_tools import RS_BITMAP, RS_COPY, check_completed, check_err_cause, read_areas
from env.regmap import R
from env.stimulus import decode_job, rebuild_job, rebuild_positions
from model.top_model import error_outcome


@pyuvm.test()
class RbdReadErrorTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        env.mem.set_stalls(prob=0.1, max_run=3)
        sl, de = int(AxiResp.SLVERR), int(AxiResp.DECERR)

        def rbd(q, tag, idx, count, e=None):
            prof = env.profiles[idx]
            e = rng.randint(1, prof.nk) if e is None else e
            return rebuild_job(env, q, tag, idx, rebuild_positions(rng, prof, e),
                               [rng.choice([0, 0, 1]) for _ in range(count)])

        p0 = env.profiles[0]
        a = rbd(0, 0x5B00, 0, 2)
        b = rbd(0, 0x5B01, 0, 3, e=p0.nk // 2)  # SLVERR on the list
        c = decode_job(env, 0, 0x5B02, 0, [1, 0])
        d = rbd(0, 0x5B03, 1, 4)  # SLVERR on the second codeword burst
        e = rbd(0, 0x5B04, 0, 2)
        f = rbd(q1, 0x5B80, 1, 2, e=env.profiles[1].nk)  # DECERR on the list
        g = rbd(q1, 0x5B81, 0, 3)  # SLVERR on the last codeword burst
        h = rbd(q1, 0x5B82, 1, 2)
        rules = []
        lo, hi = next((x, y) for s, x, y in read_areas(b) if s == RS_BITMAP)
        rules.append(env.mem.add_error("r", lo, hi, sl, ids=RS_BITMAP, beats="all"))
        b.outcomes = [error_outcome("r", RS_BITMAP, sl)]
        lo, hi = read_areas(d)[0][1:]
        rules.append(env.mem.add_error("r", lo, hi, sl, ids=RS_COPY[0], beats="first", skip=1))
        d.outcomes = [error_outcome("r", RS_COPY[0], sl)]
        lo, hi = next((x, y) for s, x, y in read_areas(f) if s == RS_BITMAP)
        rules.append(env.mem.add_error("r", lo, hi, de, ids=RS_BITMAP, beats="all"))
        f.outcomes = [error_outcome("r", RS_BITMAP, de)]
        lo, hi = read_areas(g)[0][1:]
        rules.append(env.mem.add_error("r", hi - 1, hi, sl, ids=RS_COPY[0], beats="last"))
        g.outcomes = [error_outcome("r", RS_COPY[0], sl)]
        require_units(*REBUILD_UNITS)
        await env.drv.submit(0, [a, b, c, d, e])
        await env.drv.submit(q1, [f, g, h])
        await self.finish()
        if any(r.hits != 1 for r in rules):
            raise AssertionError(f"error rules not hit once: {[r.hits for r in rules]}")
        check_completed(env, [a, b, c, d, e, f, g, h], {
            0x5B00: 0, 0x5B01: b.outcomes[0].status, 0x5B02: 0, 0x5B03: d.outcomes[0].status,
            0x5B04: 0, 0x5B80: f.outcomes[0].status, 0x5B81: g.outcomes[0].status, 0x5B82: 0})
        await check_err_cause(env, R["ERS_ERR_JOB"], "after read errors")
