"""The requirements' corner case "SLVERR on the third copy's last burst": a three-copy
combine-and-decode job gets SLVERR on the last beat of the last burst of its third copy, after
every other burst of the job has been read. It completes once with the read-error status, stream
"copy 2" and SLVERR; the combine job before it, the decode job after it in the same queue and the
jobs of another queue complete with correct data and records; the whole memory is checked at the
end."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import RS_COPY, check_completed, read_areas
from env.stimulus import decode_job, stream_job
from model.top_model import error_outcome


@pyuvm.test()
class CombineLastBurstErrorTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        t = env.profiles[0].t
        sl = int(AxiResp.SLVERR)
        a = stream_job(env, 0, 0x130, 0, [rng.randint(0, t)], copies=3)
        b = stream_job(env, 0, 0x131, 0, [rng.randint(0, t) for _ in range(3)], copies=3)
        c = decode_job(env, 0, 0x132, 0, [rng.randint(0, t)])
        d = decode_job(env, q1, 0x230, 0, [rng.randint(0, t) for _ in range(2)])
        e = stream_job(env, q1, 0x231, 0, [rng.randint(0, t)], copies=2)
        stream, lo, hi = read_areas(b)[2]
        if stream != RS_COPY[2]:
            raise AssertionError("third copy's read area not found")
        rule = env.mem.add_error("r", hi - 1, hi, sl, ids=RS_COPY[2], beats="last")
        b.outcomes = [error_outcome("r", RS_COPY[2], sl)]
        await env.drv.submit(0, [a, b, c])
        await env.drv.submit(q1, [d, e])
        await self.finish()
        if rule.hits != 1:
            raise AssertionError(f"the third copy's last burst got {rule.hits} errors")
        check_completed(env, [a, b, c, d, e])
