"""RS(255,239) hard decoding (boot: RS(255,247)) of multi-codeword jobs back to back from one
queue with random memory latency and backpressure on every AXI channel: three jobs of 64
contiguous codewords (0..t errors per codeword, some t+1), and jobs of 1, 5 and 17 codewords;
sources and destinations at random, aligned and odd byte offsets. The queue's address
extension is non-zero (rings placed in the same window): every AR and AW address must carry it
in bits 63:40."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job


@pyuvm.test()
class DecJobsTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        ext = 0x5A5A5A
        env.addr_ext[0] = ext
        await self.bring_up()
        env.mem.set_stalls(prob=0.25, max_run=6)
        t = env.profiles[0].t

        def errors(count):
            return [t + 1 if rng.random() < 1 / 16 else rng.randint(0, t) for _ in range(count)]

        layout = [(64, 0, 0), (64, 1, 15), (64, None, None), (1, 7, 3), (5, None, None),
                  (17, 0, 9)]
        jobs = [decode_job(env, 0, 0x200 + i, 0, errors(n), s, d)
                for i, (n, s, d) in enumerate(layout)]
        env.logger.info(f"{len(jobs)} jobs, {sum(j.desc.count for j in jobs)} codewords, "
                        f"{sum(j.n_unc for j in jobs)} uncorrectable in the model")
        await self.env.drv.submit(0, jobs)
        await self.finish()
        bad = [f"{kind} 0x{b.addr:016x}" for kind, lst in (("AR", env.monitor.ar),
                                                         ("AW", env.monitor.aw))
               for b in lst if b.addr >> 40 != ext]
        if bad:
            raise AssertionError(f"addresses without the extension 0x{ext:06x}: {bad[:4]}")
