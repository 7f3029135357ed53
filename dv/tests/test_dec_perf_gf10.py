"""Decode rate of RS(528,514) in GF(2^10) (shipped profile 1, no backpressure), as the
specification's targets table measures it: 64 x 660 B / cycles from the job's first to last data
R handshake, over one job of 64 contiguous codewords with at most 7 errors each (the
configuration's target, env.perf.TARGETS: >= 12 input bytes per cycle in enterprise, >= 24 in
wide), at a memory read latency of 2 cycles (DecPerfGf10Test) and 128 cycles
(DecPerfGf10Lat128Test), set with the test memory's fixed read latency (AR handshake to first R
handshake, every burst, pipelined). Also reported: AXI read busy over the same cycles, the cycles
with RVALID high and RREADY low (the engine holding the read data back), and the first R to first
data W and last R to last data W distances. The figures are printed and written to
perf_dec_gf10.json (latency 2) or perf_dec_gf10_lat128.json in the simulation's build folder; a
missed target fails the test, and wrong data always fails."""

import json

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.perf import read_window, target, write_window
from env.stimulus import decode_job
from model.top_model import PKGC


@pyuvm.test()
class DecPerfGf10Test(ErsBaseTest):
    budget_cycles = 1_000_000
    read_latency = 2
    json_name = "perf_dec_gf10.json"

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        tgt_bpc = target(env, "gf10_bpc")
        env.mem.set_read_latency(self.read_latency)
        await self.bring_up()
        prof = env.profiles[1]
        if (prof.m, prof.n, prof.k) != (10, 528, 514):
            raise AssertionError("the GF(2^10) decode target is specified for RS(528,514)")
        job = decode_job(env, 0, 0x410, 1, [rng.randint(0, 7) for _ in range(64)], 0, 0)
        mon = env.monitor
        rready_low0 = mon.rready_low
        await env.drv.submit(0, [job])
        await env.drv.run_until_done([0], interval=100)
        r0, r1 = read_window(env, job, (PKGC["RS_COPY0"],))
        w0, w1 = write_window(env, job)
        await self.finish()
        cycles = r1 - r0 + 1
        res = {
            "bench": env.cfg_name,
            "read_latency": self.read_latency,
            "decode_input_bytes_per_cycle": round(64 * prof.cw_bytes / cycles, 3),
            "r_window_cycles": cycles,
            "axi_read_busy": round(sum(1 for b in mon.r if r0 <= b.cycle <= r1) / cycles, 4),
            "rready_low_cycles": mon.rready_low - rready_low0,
            "first_r_to_first_w": w0 - r0,
            "last_r_to_last_w": w1 - r1,
            "w_window_cycles": w1 - w0 + 1,
        }
        for key, val in res.items():
            env.logger.info(f"PERF {key}: {val}")
        with open(results_dir() / self.json_name, "w") as fh:
            json.dump(res, fh, indent=1)
        if res["decode_input_bytes_per_cycle"] < tgt_bpc:
            raise AssertionError(f"PERF TARGET MISSED at read latency {self.read_latency}: "
                                 f"RS(528,514) decode "
                                 f"{res['decode_input_bytes_per_cycle']} input B/cycle < "
                                 f"{tgt_bpc} ({res})")


@pyuvm.test()
class DecPerfGf10Lat128Test(DecPerfGf10Test):
    read_latency = 128
    json_name = "perf_dec_gf10_lat128.json"
