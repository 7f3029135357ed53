"""RS(255,239) encode rate after the memory's read latency rises (Architecture, "Read-ahead
allowance": a slower memory raises the allowance "cycle by cycle from the first burst that
waits longer"; the encode
target as the specification's targets table measures it, env.perf.TARGETS). The test memory
answers every read burst 2 cycles after its AR (the test memory's fixed read latency); a
64-codeword encode job runs; then, with no reset, the memory answers 128 cycles after AR and a
second 64-codeword encode job runs. For each job, and the second is the one that meets the new
latency: codeword bytes written / cycles from the job's first to its last data W handshake
(target >= 15 in enterprise). The memory latency seen on each job's copy-0 bursts must be the
one set (a check of the test memory). Figures are printed and written to
perf_enc_lat_rise.json in the simulation's build folder; a missed target fails the test after
the figures are written; wrong data always fails (the scoreboard)."""

import json

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units, results_dir
from env.perf import target, write_window
from env.regmap import R, field
from env.stimulus import encode_job
from model.top_model import PKGC

LATENCIES = (2, 128)  # memory read latency of the first job, then of the second
COUNT = 64


@pyuvm.test()
class EncPerfLatRiseTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*ENCODE_UNITS)
        env = self.env
        mon = env.monitor
        tgt_bpc = target(env, "enc_bpc")
        env.mem.set_read_latency(LATENCIES[0])
        await self.bring_up()
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the encode target is specified for RS(255,239)")
        res = {"jobs": []}
        misses = []
        for i, lat_set in enumerate(LATENCIES):
            if i:
                # No reset: the memory becomes slower between the jobs.
                await env.clk.core_cycles(500)
                env.mem.set_read_latency(lat_set)
            job = encode_job(env, 0, 0x8A0 + i, 0, COUNT, 0, 0)
            t0 = mon.cycle
            await env.drv.submit(0, [job])
            await env.drv.run_until_done([0], interval=100)
            first, last = write_window(env, job)
            cycles = last - first + 1
            mem_lat = mon.read_latencies(ids=(PKGC["RS_COPY0"],), after=t0)
            pace = await env.regs.rd(R["ERS_R_PACE_STATUS"])
            fig = {"read_latency": lat_set,
                   "encode_bytes_per_cycle": round(COUNT * prof.cw_bytes / cycles, 3),
                   "w_window_cycles": cycles,
                   "mem_read_latency_min": min(mem_lat),
                   "mem_read_latency_max": max(mem_lat),
                   "copy0_bursts": len(mem_lat),
                   "pace_status_allow": field(pace, "PACE_ALLOW"),
                   "pace_status_lat": field(pace, "PACE_LAT")}
            res["jobs"].append(fig)
            where = f"job {i + 1} (read latency {lat_set}{', after 2' if i else ''})"
            for key, val in fig.items():
                env.logger.info(f"PERF {where} {key}: {val}")
            if fig["mem_read_latency_min"] != lat_set:
                raise AssertionError(f"test memory: copy-0 bursts of {where} answered "
                                     f"{fig['mem_read_latency_min']} cycles after their AR at "
                                     f"the earliest, {lat_set} set")
            if fig["encode_bytes_per_cycle"] < tgt_bpc:
                misses.append(f"{where}: encode {fig['encode_bytes_per_cycle']} B/cycle < "
                              f"{tgt_bpc}")
        await self.finish()
        res["targets_missed"] = misses
        with open(results_dir() / "perf_enc_lat_rise.json", "w") as fh:
            json.dump(res, fh, indent=1)
        if misses:
            raise AssertionError("PERF TARGET MISSED after the read latency rose: "
                                 + "; ".join(misses))
