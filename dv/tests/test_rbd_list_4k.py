"""Rebuild latency with the position list across a 4 KB boundary (Architecture, "Rebuild path",
targets: RS(255,239) with 16 erased positions, last R to first W of a codeword at most 32
cycles, isolated and worst of 64; memory formats: any byte address is legal, the list address
even). Enterprise profile 0, no backpressure, the test memory answering every read burst 2
cycles after its AR. Rebuild jobs of 8 codewords, each missing the same 16 random positions,
one job at a time, whose 32-byte list (16 entries of 2 bytes) starts 2, 6, 12, 16, 20 and 26
bytes below a 4 KB boundary (so the engine reads it in two bursts), and, as the same
measurement with the list inside one page, 32 and 64 bytes below it. For every codeword of
every job: last data R handshake of its source bytes to the W handshake of its first
destination byte, at most 32 cycles. Every codeword must be rebuilt (the model) and is
checked by the scoreboard; the figures are printed and written to perf_rbd_list_4k.json in the
simulation's build folder; a missed target fails the test after they are written."""

import json

import pyuvm

from env.base_test import ErsBaseTest
from env.config import REBUILD_UNITS, require_units, results_dir
from env.perf import codeword_latencies
from env.stimulus import rebuild_job, rebuild_positions

PAGE = 4096
LIST_BYTES = 32  # 16 entries of 2 bytes
BELOW = (2, 6, 12, 16, 20, 26, 32, 64)  # list start, bytes below a 4 KB boundary
COUNT = 8
N_LIST = 16
TARGET_LAT = 32  # Architecture, "Rebuild path", targets


@pyuvm.test()
class RbdList4kTest(ErsBaseTest):
    budget_cycles = 800_000

    async def body(self):
        env = self.env
        rng = env.rng
        env.mem.set_read_latency(2)
        await self.bring_up()
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the rebuild latency target is specified for RS(255,239)")
        require_units(*REBUILD_UNITS)
        listed = rebuild_positions(rng, prof, N_LIST)
        alloc = env.memmap.data
        res = {"listed": sorted(listed), "jobs": []}
        misses = []
        for i, below in enumerate(BELOW):

            def place(nbytes, name, misalign=None, align=64, below=below):
                """The position list `below` bytes under a 4 KB boundary; other buffers as
                the memory map places them (source and destination at offset 0)."""
                if "position list" not in name:
                    return alloc(nbytes, name, misalign, align)
                chunk = alloc(nbytes + 2 * PAGE, name, 0)
                return (chunk + PAGE + PAGE - 1) // PAGE * PAGE - below

            env.memmap.data = place
            try:
                job = rebuild_job(env, 0, 0x5E00 + i, 0, listed, [0] * COUNT, src_misalign=0,
                                  dst_misalign=0)
            finally:
                env.memmap.data = alloc
            crosses = job.plist // PAGE != (job.plist + LIST_BYTES - 1) // PAGE
            if (job.plist + below) % PAGE or crosses != (below < LIST_BYTES):
                raise AssertionError(f"stimulus: list at 0x{job.plist:x} for {below} bytes "
                                     f"below a 4 KB boundary")
            if not all(r.rebuilt for r in job.results):
                raise AssertionError("the model does not rebuild every codeword of the job")
            await env.drv.submit(0, [job])
            await env.drv.run_until_done([0], interval=50)
            lat = codeword_latencies(env, job)
            fig = {"list_addr": f"0x{job.plist:x}", "bytes_below_4k": below,
                   "crosses_4k": crosses, "latency_max": max(lat),
                   "latency_all": lat}
            res["jobs"].append(fig)
            env.logger.info(f"PERF list {below} bytes below 4 KB (0x{job.plist:x}): last R to "
                            f"first W per codeword {lat}")
            if max(lat) > TARGET_LAT:
                misses.append(f"list {below} bytes below 4 KB: latency {max(lat)} (codeword "
                              f"{lat.index(max(lat))}) > {TARGET_LAT} cycles")
            await env.clk.core_cycles(500)
        await self.finish()
        res["targets_missed"] = misses
        with open(results_dir() / "perf_rbd_list_4k.json", "w") as fh:
            json.dump(res, fh, indent=1)
        if misses:
            raise AssertionError("PERF TARGET MISSED (RS(255,239), 16 erased, 8-codeword "
                                 "jobs): " + "; ".join(misses))
