"""Every queue at once with different weights: each queue gets a number of single-codeword
decode jobs proportional to its weight, all submitted while the engine is disabled, then the
engine is enabled. Every job completes once, in submission order within its queue, with every
byte checked; while every queue still has work, the dispatch order (the order of the jobs'
first data reads) gives each queue its weighted round-robin share within one round. The window
starts at the first grant of the last queue to be granted (until then some queues' descriptors
are still being fetched) and ends at the last grant of the first queue to run out of jobs."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job
from model.top_model import PKGC, wrr_share

ROUNDS = 5  # rounds of jobs per queue; twice as many with two queues, where the start-up
#             grants (one queue's descriptors fetched before the other's) take most of a round


@pyuvm.test()
class MultiQueueTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        nq = env.params["N_QUEUES"]
        weights = [1 + (q * 3) % 4 for q in range(nq)] if nq > 2 else [1, 3]
        rounds = ROUNDS if nq > 2 else 2 * ROUNDS
        ring = 1 << (rounds * max(weights)).bit_length()
        await self.bring_up(queues=range(nq), sq_size=ring, cq_size=ring, weights=weights)
        await env.drv.enable(False)
        t = env.profiles[0].t
        jobs = {}
        for q in range(nq):
            jobs[q] = [decode_job(env, q, (q << 8) | i, 0, [env.rng.randint(0, t)])
                       for i in range(rounds * weights[q])]
            await env.drv.submit(q, jobs[q])
        await env.drv.enable(True)
        await self.finish()
        # Dispatch order from the first copy-0 read of each job.
        owner = {}
        for q, lst in jobs.items():
            for j in lst:
                owner[j.src] = q
        nb = env.params["AXI_DW"] // 8
        order = []
        seen = set()
        for b in env.monitor.ar:
            if b.id != PKGC["RS_COPY0"]:
                continue
            for src, q in owner.items():
                if src not in seen and (src // nb) * nb == (b.addr // nb) * nb:
                    seen.add(src)
                    order.append(q)
                    break
        total = {q: len(lst) for q, lst in jobs.items()}
        # The saturated window runs from the first grant of the last queue to be granted at all
        # (before it, a queue whose descriptors are still being fetched is not eligible and the
        # work-conserving arbiter serves the others) to the last grant of the first queue that
        # runs out of jobs.
        first = {}
        for i, q in enumerate(order):
            first.setdefault(q, i)
        start = max(first.values()) if len(first) == nq else len(order)
        end, cum = len(order) - 1, {q: 0 for q in range(nq)}
        for i, q in enumerate(order):
            cum[q] += 1
            if cum[q] == total[q]:
                end = i
                break
        if start > end:
            raise AssertionError(f"no window with every queue backlogged: dispatch order {order}")
        count = {q: 0 for q in range(nq)}
        for q in order[start:end + 1]:
            count[q] += 1
        window = end + 1 - start
        share = wrr_share(weights, range(nq))
        env.logger.info(f"weights {weights}; dispatch order {order}; saturated window "
                        f"{start}..{end}: {count}")
        off = {q: count[q] - share[q] * window for q in range(nq)}
        bad = {q: round(v, 1) for q, v in off.items() if abs(v) > weights[q] + 1}
        if len(order) != sum(total.values()):
            raise AssertionError(f"{len(order)} jobs seen reading data, {sum(total.values())} "
                                 f"submitted")
        if bad:
            raise AssertionError(f"WRR share off by more than one round: {bad} (weights "
                                 f"{weights}, window {start}..{end}, counts {count}, dispatch "
                                 f"order {order})")
