"""Rebuild jobs interleaved with decode, encode and combine-and-decode jobs on other queues,
under AXI backpressure on every channel (Architecture, "Rebuild path": rebuild codewords share
the decode path in stream order, the rebuilt ones leave through the corrector in codeword
order with the decode path's codewords; "Job flow and ordering"). Queue 0 runs rebuild jobs
(rebuilt, fallen-back and uncorrectable codewords, e from 0 to n-k, both fields); the last
queue runs decode jobs with and without an erasure bitmap, encode jobs and combine-and-decode
jobs of two and three copies; in the enterprise configuration queue 1 runs a second stream of
rebuild jobs of another profile. All are submitted at once; every job's data, records and
completion come from the model; the whole memory is checked at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, REBUILD_UNITS, require_units
from env.stimulus import (combine_job, decode_job, describe_rebuild, encode_job, rebuild_job,
                          rebuild_positions, stream_job, three_copies, two_copies)
from model.top_model import OP_REBUILD


def rebuild_mix(env, q, tag, idx, n):
    rng = env.rng
    prof = env.profiles[idx]
    jobs = []
    for _ in range(n):
        e = rng.randint(0, prof.nk)
        vmax = (prof.nk - e) // 2
        extra = [rng.choice([0, 0, 0, 1, vmax, vmax + 1]) if e < prof.nk else 0
                 for _ in range(rng.randint(1, 5))]
        jobs.append(rebuild_job(env, q, tag, idx, rebuild_positions(rng, prof, e), extra))
        tag += 1
    return jobs


@pyuvm.test()
class RbdMixTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        qo = nq - 1
        queues = (0, 1, qo) if nq > 2 else (0, qo)
        await self.bring_up(queues=queues, sq_size=32, cq_size=32)
        env.mem.set_stalls(prob=0.25, max_run=6)
        p0 = env.profiles[0]
        t = p0.t
        jobs = {q: [] for q in queues}
        jobs[0] = rebuild_mix(env, 0, 0x5700, 0, 8) + rebuild_mix(env, 0, 0x5780, 1, 3)
        if nq > 2:
            jobs[1] = rebuild_mix(env, 1, 0x5800, 1, 4) + rebuild_mix(env, 1, 0x5880, 0, 4)
        other = []
        tag = 0x5900
        for i in range(4):
            other.append(decode_job(env, qo, tag, 0, [rng.randint(0, t + 1) for _ in range(3)]))
            other.append(stream_job(env, qo, tag + 1, 0, [rng.randint(0, t // 2)
                                                          for _ in range(2)],
                                    erasures=[rng.randint(0, t), rng.randint(0, t)]))
            other.append(encode_job(env, qo, tag + 2, i % 2, 2))
            other.append(combine_job(env, qo, tag + 3, 0,
                                     [three_copies(rng, p0, 4, 1, 2),
                                      three_copies(rng, p0, 2, 0, 1)]))
            other.append(combine_job(env, qo, tag + 4, 1,
                                     [two_copies(rng, env.profiles[1], 2, 1)]))
            tag += 0x10
        jobs[qo] = other
        for q in queues:
            for j in jobs[q]:
                if j.desc.opcode == OP_REBUILD:
                    env.logger.info(describe_rebuild(j))
        require_units(*REBUILD_UNITS, *ENCODE_UNITS)
        for q in queues:
            await env.drv.submit(q, jobs[q])
        await self.finish()
