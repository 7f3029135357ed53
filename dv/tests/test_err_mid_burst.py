"""A read error in the middle of a burst: a decode job's copy-0 read answers SLVERR on the beat
that holds the middle of its second codeword, so the codeword is cut short there (the rest
completed with dummy beats flagged discard). The job completes once with the read-error status,
stream "copy 0" and SLVERR; the jobs right behind it in the same queue and in another queue,
whose codewords follow the cut one through the datapath, complete with correct data and
records; the whole memory is checked at the end."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import RS_COPY, check_completed
from env.stimulus import decode_job, encode_job
from model.top_model import error_outcome


@pyuvm.test()
class MidBurstErrorTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        t = env.profiles[0].t
        cwb = env.profiles[0].cw_bytes
        a = decode_job(env, 0, 0x140, 0, [rng.randint(0, t) for _ in range(4)], src_misalign=0)
        b = decode_job(env, 0, 0x141, 0, [rng.randint(0, t) for _ in range(2)])
        c = encode_job(env, 0, 0x142, 0, 1)
        d = decode_job(env, q1, 0x240, 0, [rng.randint(0, t) for _ in range(2)])
        # The middle beat of the 16-beat burst that holds the middle of codeword 1 (bursts
        # start every 16 beats from the bus-aligned source unless a 4 KB boundary cuts one).
        burst = 16 * env.mem.nb
        mid = a.src + (cwb + cwb // 2) // burst * burst + 8 * env.mem.nb
        rule = env.mem.add_error("r", mid, mid + 1, AxiResp.SLVERR, ids=RS_COPY[0],
                                 beats="range")
        a.outcomes = [error_outcome("r", RS_COPY[0], int(AxiResp.SLVERR))]
        await env.drv.submit(0, [a, b, c])
        await env.drv.submit(q1, [d])
        await self.finish()
        given = env.mem.errors("r")
        if rule.hits != 1 or len(given) != 1:
            raise AssertionError(f"mid-burst error given {rule.hits} times")
        if given[0].beat in (0, given[0].len):
            raise AssertionError(f"error fell on beat {given[0].beat} of a {given[0].len + 1}-beat "
                                 f"burst, not inside it")
        check_completed(env, [a, b, c, d])
