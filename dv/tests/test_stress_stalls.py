"""Long random stalls on every AXI channel with small completion rings consumed slowly: up to
three queues with 4-entry CQs and 8-entry SQs each get a mix of encode, decode, bitmap
(erasure) decode and combine-and-decode jobs of 1 to 6 codewords. AR, R, AW, W and B stall at
random (a stall starts with probability 0.03 per cycle and lasts up to 200 cycles), so
completion entries reach memory long before their B responses, and software, polling each
queue only every few hundred cycles, consumes entries by their phase bit and returns them with
CQ_HEAD while the engine still waits for their B (the software head may pass the CQ tail). The
job flow requires a dispatch to keep jobs in flight plus CQ occupancy below the CQ size, and
every accepted descriptor to get exactly one completion, in submission order within its queue:
every completion entry, data byte and status record is checked against the reference model,
the bound checkers watch the credit and the protocol, and at the end every queue is drained
and the engine idle."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.stimulus import encode_job, stream_job

SQ_SIZE = 8
CQ_SIZE = 4
JOBS_PER_QUEUE = 7
POLL_CYCLES = 300  # software's polling interval per queue


@pyuvm.test()
class StressStallsTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*sorted(set(DECODE_UNITS + ENCODE_UNITS)))
        env = self.env
        drv = env.drv
        rng = env.rng
        queues = list(range(min(3, env.params["N_QUEUES"])))
        await self.bring_up(queues=queues, sq_size=SQ_SIZE, cq_size=CQ_SIZE)
        env.mem.set_stalls(prob=0.03, max_run=200)
        t = env.profiles[0].t

        def errors(count):
            return [rng.randint(0, t) for _ in range(count)]

        kinds = ["enc", "dec", "bmp", "comb2", "comb3"]
        pending = {}
        for q in queues:
            jobs = []
            for i in range(JOBS_PER_QUEUE):
                tag = (q << 8) | i
                kind = kinds[(i + q) % len(kinds)]
                n = rng.randint(1, 6)
                if kind == "enc":
                    jobs.append(encode_job(env, q, tag, 0, n))
                elif kind == "dec":
                    jobs.append(stream_job(env, q, tag, 0, errors(n)))
                elif kind == "bmp":
                    # Errors and erasures within the correction capability: 2v + e <= 2t.
                    era = [rng.randint(0, t) for _ in range(n)]
                    errs = [rng.randint(0, (2 * t - e) // 2) for e in era]
                    jobs.append(stream_job(env, q, tag, 0, errs, erasures=era))
                else:
                    jobs.append(stream_job(env, q, tag, 0, errors(n), copies=int(kind[-1])))
            pending[q] = jobs
        env.logger.info(f"{sum(len(j) for j in pending.values())} jobs on {len(queues)} queues")
        # Software keeps each SQ as full as the ring allows, so that the CQ credit, not the
        # SQ, limits dispatch, and consumes completions only at its polling interval.
        while any(pending.values()) or any(drv.queues[q].pending for q in queues):
            for q in queues:
                qm = drv.queues[q]
                room = qm.sq_free()
                if pending[q] and room > 0:
                    await drv.submit(q, pending[q][:room])
                    pending[q] = pending[q][room:]
            await env.clk.core_cycles(POLL_CYCLES)
            for q in queues:
                if drv.queues[q].pending:
                    await drv.poll(q)
        env.mem.set_stalls(0)
        await self.finish()
