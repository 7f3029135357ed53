"""Decode rate of RS(255,223) with 16 errors in every codeword (wide configuration, no
backpressure): a t = 16 solver run takes 32 cycles against 8 beats a codeword at P = 32, so
codewords back to back at the full rate keep every one of the four solvers busy (architecture
chapter, "Configurations"). RS(255,223) in GF(2^8), first consecutive root 0, is written into
profile 2; one job of 64 contiguous codewords, each with exactly 16 symbol errors at random
positions, runs at a memory read latency of 2 cycles (the test memory's fixed read latency, AR
handshake to first R handshake, every burst, pipelined). Measured as the first row of the
specification's targets table: 64 x 255 B / cycles from the job's first to last data R
handshake (the configuration's target, env.perf.TARGETS: at least 28 input bytes per cycle in
wide; the other configurations specify none, and the test fails there). Also reported: AXI read
busy over the same cycles, the cycles with RVALID high and RREADY low, the last R to first W
latency of every codeword (minimum, median, maximum) and the W window. The figures are printed
and written to perf_dec_223.json in the simulation's build folder; a missed target fails the
test after the figures are written; wrong data always fails (the scoreboard)."""

import json
import statistics

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.perf import codeword_latencies, read_window, target, write_window
from env.stimulus import decode_job
from model.top_model import PKGC, Profile

PROFILE_INDEX = 2
COUNT = 64


@pyuvm.test()
class DecPerf223Test(ErsBaseTest):
    budget_cycles = 1_000_000
    read_latency = 2

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        tgt_bpc = target(env, "dec223_bpc")
        env.mem.set_read_latency(self.read_latency)
        await self.bring_up()
        prof = Profile(0, 255, 223)
        if not await env.drv.set_profile(PROFILE_INDEX, prof):
            raise AssertionError(f"{prof.name()} refused by the commit check")
        env.profiles[PROFILE_INDEX] = prof
        job = decode_job(env, 0, 0x430, PROFILE_INDEX, [prof.t] * COUNT, 0, 0)
        if not all(r.ok and r.n_err == prof.t for r in job.results):
            raise AssertionError("the model does not correct 16 errors in every codeword")
        mon = env.monitor
        rready_low0 = mon.rready_low
        await env.drv.submit(0, [job])
        await env.drv.run_until_done([0], interval=100)
        r0, r1 = read_window(env, job, (PKGC["RS_COPY0"],))
        w0, w1 = write_window(env, job)
        lat = codeword_latencies(env, job)
        await self.finish()
        cycles = r1 - r0 + 1
        res = {
            "bench": env.cfg_name,
            "profile": prof.name(),
            "errors_per_codeword": prof.t,
            "read_latency": self.read_latency,
            "decode_input_bytes_per_cycle": round(COUNT * prof.cw_bytes / cycles, 3),
            "r_window_cycles": cycles,
            "axi_read_busy": round(sum(1 for b in mon.r if r0 <= b.cycle <= r1) / cycles, 4),
            "rready_low_cycles": mon.rready_low - rready_low0,
            "latency_min_64": min(lat),
            "latency_median_64": statistics.median(lat),
            "latency_max_64": max(lat),
            "w_window_cycles": w1 - w0 + 1,
            "last_r_to_last_w": w1 - r1,
        }
        misses = []
        if res["decode_input_bytes_per_cycle"] < tgt_bpc:
            misses.append(f"RS(255,223) decode with 16 errors a codeword "
                          f"{res['decode_input_bytes_per_cycle']} input B/cycle < {tgt_bpc}")
        res["targets_missed"] = misses
        for key, val in res.items():
            env.logger.info(f"PERF {key}: {val}")
        env.logger.info(f"PERF latency per codeword: {lat}")
        with open(results_dir() / "perf_dec_223.json", "w") as fh:
            json.dump(dict(res, latency_all_64=lat), fh, indent=1)
        if misses:
            raise AssertionError(f"PERF TARGET MISSED at read latency {self.read_latency}: "
                                 + "; ".join(misses))
