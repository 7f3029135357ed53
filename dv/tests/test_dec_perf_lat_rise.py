"""RS(255,239) decode rate after the memory's read latency rises (Architecture, "Read-ahead
allowance": a slower memory raises the allowance "cycle by cycle from the first burst that
waits longer", and the specification's decode figures hold at any memory latency that the
reads outstanding cover; the targets as the specification's targets table measures them, env.perf.TARGETS). The test
memory answers every read burst 2 cycles after its AR (the test memory's fixed read latency);
a 64-codeword decode job of at most 8 errors a codeword runs; then, with no reset, the memory
answers 128 cycles after AR and a second such job runs. For each job, and the second is the one
that meets the new latency:
  * input bytes per cycle: 64 x 255 B / cycles from the job's first to last data R handshake
    (target >= 14 in enterprise);
  * AXI read busy: R handshakes / the same cycles (target >= 85 %);
  * latency: last data R handshake of each codeword to the W handshake of its first byte, worst
    of 64 (target <= 48 cycles).
The memory latency seen on each job's copy-0 bursts must be the one set (a check of the test
memory). Figures and PACE_STATUS after each job are printed and written to
perf_dec_lat_rise.json in the simulation's build folder; a missed target fails the test after
the figures are written; wrong data always fails (the scoreboard)."""

import json
import statistics

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.perf import codeword_latencies, read_window, target
from env.regmap import R, field
from env.stimulus import decode_job
from model.top_model import PKGC

LATENCIES = (2, 128)  # memory read latency of the first job, then of the second
COUNT = 64


@pyuvm.test()
class DecPerfLatRiseTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        mon = env.monitor
        tgt_bpc, tgt_busy, tgt_lat = (target(env, k) for k in ("dec_bpc", "dec_busy", "dec_lat"))
        env.mem.set_read_latency(LATENCIES[0])
        await self.bring_up()
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the performance targets are specified for RS(255,239)")
        res = {"jobs": []}
        misses = []
        for i, lat_set in enumerate(LATENCIES):
            if i:
                # No reset: the memory becomes slower between the jobs.
                await env.clk.core_cycles(500)
                env.mem.set_read_latency(lat_set)
            job = decode_job(env, 0, 0x4A0 + i, 0, [rng.randint(0, 8) for _ in range(COUNT)],
                             0, 0)
            t0 = mon.cycle
            await env.drv.submit(0, [job])
            await env.drv.run_until_done([0], interval=100)
            first, last = read_window(env, job, (PKGC["RS_COPY0"],))
            cycles = last - first + 1
            busy = sum(1 for b in mon.r if first <= b.cycle <= last) / cycles
            lat = codeword_latencies(env, job)
            mem_lat = mon.read_latencies(ids=(PKGC["RS_COPY0"],), after=t0)
            pace = await env.regs.rd(R["ERS_R_PACE_STATUS"])
            fig = {"read_latency": lat_set,
                   "decode_input_bytes_per_cycle": round(COUNT * prof.cw_bytes / cycles, 3),
                   "axi_read_busy": round(busy, 4),
                   "window_cycles": cycles,
                   "latency_max_64": max(lat),
                   "latency_min_64": min(lat),
                   "latency_median_64": statistics.median(lat),
                   "latency_all_64": lat,
                   "mem_read_latency_min": min(mem_lat),
                   "mem_read_latency_max": max(mem_lat),
                   "copy0_bursts": len(mem_lat),
                   "pace_status_allow": field(pace, "PACE_ALLOW"),
                   "pace_status_lat": field(pace, "PACE_LAT")}
            res["jobs"].append(fig)
            where = f"job {i + 1} (read latency {lat_set}{', after 2' if i else ''})"
            for key, val in fig.items():
                if key != "latency_all_64":
                    env.logger.info(f"PERF {where} {key}: {val}")
            env.logger.info(f"PERF {where} latency per codeword: {lat}")
            if fig["mem_read_latency_min"] != lat_set:
                raise AssertionError(f"test memory: copy-0 bursts of {where} answered "
                                     f"{fig['mem_read_latency_min']} cycles after their AR at "
                                     f"the earliest, {lat_set} set")
            if fig["decode_input_bytes_per_cycle"] < tgt_bpc:
                misses.append(f"{where}: decode input {fig['decode_input_bytes_per_cycle']} "
                              f"B/cycle < {tgt_bpc}")
            if fig["axi_read_busy"] < tgt_busy:
                misses.append(f"{where}: AXI read busy {fig['axi_read_busy']:.1%} < "
                              f"{tgt_busy:.0%}")
            if fig["latency_max_64"] > tgt_lat:
                misses.append(f"{where}: latency {fig['latency_max_64']} (worst of 64) > "
                              f"{tgt_lat} cycles")
        await self.finish()
        res["targets_missed"] = misses
        with open(results_dir() / "perf_dec_lat_rise.json", "w") as fh:
            json.dump(res, fh, indent=1)
        if misses:
            raise AssertionError("PERF TARGET MISSED after the read latency rose: "
                                 + "; ".join(misses))
