"""Per-queue completion order with jobs of several queues interleaved: up to four queues (two in
boot) each get jobs of very different lengths (encode and decode, 1 to 5 codewords), all
submitted at once, with random memory stalls. Completion entries are written in submission
order within each queue (the driver checks each one against the oldest outstanding job of its
queue) while the queues' entries interleave in time; every job completes once with correct
data and records and the whole memory is checked at the end."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import WC_CPL
from env.stimulus import decode_job, encode_job


@pyuvm.test()
class QueueInterleaveTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        nq = env.params["N_QUEUES"]
        queues = list(range(min(nq, 4)))
        await self.bring_up(queues=queues, sq_size=8, cq_size=8)
        env.mem.set_stalls(prob=0.15, max_run=4)
        t = env.profiles[0].t
        for q in queues:
            lst = []
            for i in range(5):
                n = rng.choice((1, 1, 2, 5))
                tag = (q << 8) | i
                lst.append(encode_job(env, q, tag, 0, n) if rng.random() < 0.3
                           else decode_job(env, q, tag, 0, [rng.randint(0, t)] * n))
            await env.drv.submit(q, lst)
        await self.finish()
        # Completion writes in time order, by queue (their CQ address).
        order = []
        for b in env.monitor.aw:
            if b.id != WC_CPL:
                continue
            for q in queues:
                qm = env.drv.queues[q]
                base = qm.cq_base % env.mem.size
                if base <= b.addr % env.mem.size < base + qm.cq_size * 16:
                    order.append(q)
        switches = sum(1 for a, b in zip(order, order[1:]) if a != b)
        env.logger.info(f"completion writes by queue: {order}")
        if len(order) != 5 * len(queues) or switches < len(queues):
            raise AssertionError(f"completion writes by queue {order}: expected "
                                 f"{5 * len(queues)}, interleaved")
