"""Three-read combine-and-decode rate of RS(255,239) (shipped profile 0, no backpressure),
as the specification's targets table measures it: codeword bytes written (64 x 255) / cycles
from the job's first data R handshake (any of the three copies) to its last data W handshake,
over one job of 64 codewords whose copies carry random symbol errors (outvoted, agreeing pairs
and three-way disagreements within the decoding radius; the configuration's target,
env.perf.TARGETS: >= 4.5 output bytes per cycle in enterprise, >= 9 in wide). Also reported:
the R window of the three copies, AXI read busy in it, the cycles with RVALID high and RREADY
low, and the W window. The figures are printed and written to
perf_combine.json in the simulation's build folder; a missed target fails the test, and wrong
data always fails."""

import json

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.perf import read_window, target, write_window
from env.stimulus import combine_job, three_copies
from model.top_model import PKGC


@pyuvm.test()
class CombinePerfTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        tgt_bpc = target(env, "combine_bpc")
        await self.bring_up()
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the combine target is specified for RS(255,239)")
        copies = []
        for _ in range(64):
            agree = rng.randint(0, 4)
            copies.append(three_copies(rng, prof, rng.randint(0, 12), agree,
                                       rng.randint(0, prof.nk - 2 * agree)))
        job = combine_job(env, 0, 0x420, 0, copies, misalign=(0, 0, 0), dst_misalign=0)
        mon = env.monitor
        rready_low0 = mon.rready_low
        await env.drv.submit(0, [job])
        await env.drv.run_until_done([0], interval=100)
        ids = (PKGC["RS_COPY0"], PKGC["RS_COPY1"], PKGC["RS_COPY2"])
        r0, r1 = read_window(env, job, ids)
        w0, w1 = write_window(env, job)
        await self.finish()
        out_bytes = job.desc.count * prof.cw_bytes
        res = {
            "bench": env.cfg_name,
            "combine_output_bytes_per_cycle": round(out_bytes / (w1 - r0 + 1), 3),
            "window_cycles": w1 - r0 + 1,
            "r_window_cycles": r1 - r0 + 1,
            "axi_read_busy": round(sum(1 for b in mon.r if r0 <= b.cycle <= r1)
                                   / (r1 - r0 + 1), 4),
            "rready_low_cycles": mon.rready_low - rready_low0,
            "w_window_cycles": w1 - w0 + 1,
            "uncorrectable": job.n_unc,
        }
        for key, val in res.items():
            env.logger.info(f"PERF {key}: {val}")
        with open(results_dir() / "perf_combine.json", "w") as fh:
            json.dump(res, fh, indent=1)
        if res["combine_output_bytes_per_cycle"] < tgt_bpc:
            raise AssertionError(f"PERF TARGET MISSED: three-read combine RS(255,239) "
                                 f"{res['combine_output_bytes_per_cycle']} output B/cycle < "
                                 f"{tgt_bpc} ({res})")
