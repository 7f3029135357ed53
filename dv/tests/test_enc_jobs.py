"""RS(255,239) encoding (boot: RS(255,247)) of multi-codeword jobs back to back from one queue,
with random memory latency and backpressure on every AXI channel: jobs of 64 contiguous
codewords with aligned sources and destinations, with odd offsets (source 1, destination 15),
at random offsets, and jobs of 1, 3 and 17 codewords at unaligned addresses. The queue's
address extension is non-zero: every AR and AW address must carry it in bits 63:40. Expected
codewords from the model, whose parity agrees with reedsolo and galois.ReedSolomon."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units
from env.stimulus import encode_job


@pyuvm.test()
class EncJobsTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*ENCODE_UNITS)
        env = self.env
        ext = 0x3C3C3C
        env.addr_ext[0] = ext
        await self.bring_up()
        env.mem.set_stalls(prob=0.25, max_run=6)
        layout = [(64, 0, 0), (64, 1, 15), (64, None, None), (1, 5, 11), (3, 63, 1),
                  (17, 8, 7)]
        jobs = [encode_job(env, 0, 0x700 + i, 0, n, s, d) for i, (n, s, d) in enumerate(layout)]
        env.logger.info(f"{len(jobs)} encode jobs, {sum(j.desc.count for j in jobs)} codewords, "
                        f"{env.profiles[0].name()}")
        await env.drv.submit(0, jobs)
        await self.finish()
        bad = [f"{kind} 0x{b.addr:016x}" for kind, lst in (("AR", env.monitor.ar),
                                                         ("AW", env.monitor.aw))
               for b in lst if b.addr >> 40 != ext]
        if bad:
            raise AssertionError(f"addresses without the extension 0x{ext:06x}: {bad[:4]}")
