"""Performance of RS(255,239) hard decoding (no backpressure), as the specification's targets
table measures it, at the memory read latencies that the specification names for its decode
figures (Architecture, "Read-ahead allowance"): 2 cycles (DecPerfTest), 64 (DecPerfLat64Test)
and 128 (DecPerfLat128Test), set with the test memory's fixed read latency (AR handshake to
first R handshake, every burst, pipelined), the same way at each:
  * decode input bytes per cycle: 64 x 255 B / cycles from the job's first to last data R
    handshake (target >= 14 in enterprise, >= 28 in wide);
  * AXI read busy: R handshakes / the same cycles (target >= 85%);
  * latency: last data R handshake of a codeword to the W handshake carrying its first byte,
    every codeword of the 64 (minimum, median and maximum printed) and an isolated codeword
    (target <= 48 cycles).
The targets are the configuration's (env.perf.TARGETS). Also reported: the memory read latency
the monitor saw on the job's copy-0 bursts (it must be the latency set: a check of the test
memory), the cycles with RVALID high and RREADY low, and PACE_STATUS (allowance in use and
filtered latency) after the job. The figures are printed and written to perf_dec.json (latency
2) or perf_dec_lat<L>.json in the simulation's build folder; a missed target fails the test
after the figures are written; wrong data always fails."""

import json
import statistics

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.perf import target
from env.regmap import R, field
from env.stimulus import decode_job
from model.top_model import PKGC


def job_figures(env, job):
    mon = env.monitor
    cwb = job.prof.cw_bytes
    data_id = PKGC["RS_COPY0"]
    lo, hi = job.src, job.src + job.desc.count * cwb
    beats = [b for b in mon.r if b.id == data_id and b.lo < hi and b.hi > lo]
    first, last = beats[0].cycle, beats[-1].cycle
    cycles = last - first + 1
    busy = sum(1 for b in mon.r if first <= b.cycle <= last) / cycles
    lat = []
    for c in range(job.desc.count):
        rb = mon.r_beat_with(job.src + (c + 1) * cwb - 1, data_id)
        wb = mon.w_beat_with(job.dst + c * cwb, PKGC["WC_DATA"])
        lat.append(wb.cycle - rb.cycle)
    return {"bytes_per_cycle": job.desc.count * cwb / cycles, "read_busy": busy,
            "cycles": cycles, "latency": lat, "rready_low_cycles": mon.rready_low}


@pyuvm.test()
class DecPerfTest(ErsBaseTest):
    budget_cycles = 1_000_000
    read_latency = 2
    json_name = "perf_dec.json"

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        mon = env.monitor
        lat_set = self.read_latency
        tgt_bpc, tgt_busy, tgt_lat = (target(env, k) for k in ("dec_bpc", "dec_busy", "dec_lat"))
        env.mem.set_read_latency(lat_set)
        await self.bring_up()
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the performance targets are specified for RS(255,239)")
        big = decode_job(env, 0, 0x400, 0, [rng.randint(0, 8) for _ in range(64)], 0, 0)
        rready_low0 = mon.rready_low
        t_big = mon.cycle
        await env.drv.submit(0, [big])
        await env.drv.run_until_done([0], interval=100)
        fig = job_figures(env, big)
        mem_lat = mon.read_latencies(ids=(PKGC["RS_COPY0"],), after=t_big)
        pace = await env.regs.rd(R["ERS_R_PACE_STATUS"])
        await env.clk.core_cycles(500)
        one = decode_job(env, 0, 0x401, 0, [rng.randint(0, 8)], 0, 0)
        await env.drv.submit(0, [one])
        await env.drv.run_until_done([0], interval=50)
        iso = job_figures(env, one)
        await self.finish()
        res = {
            "read_latency": lat_set,
            "decode_input_bytes_per_cycle": round(fig["bytes_per_cycle"], 3),
            "axi_read_busy": round(fig["read_busy"], 4),
            "window_cycles": fig["cycles"],
            "latency_max_64": max(fig["latency"]),
            "latency_min_64": min(fig["latency"]),
            "latency_median_64": statistics.median(fig["latency"]),
            "latency_isolated": iso["latency"][0],
            "latency_all_64": fig["latency"],
            "rready_low_cycles": fig["rready_low_cycles"] - rready_low0,
            "mem_read_latency_min": min(mem_lat),
            "mem_read_latency_median": statistics.median(mem_lat),
            "mem_read_latency_max": max(mem_lat),
            "copy0_bursts": len(mem_lat),
            "pace_status_allow": field(pace, "PACE_ALLOW"),
            "pace_status_lat": field(pace, "PACE_LAT"),
        }
        misses = []
        if res["decode_input_bytes_per_cycle"] < tgt_bpc:
            misses.append(f"decode input {res['decode_input_bytes_per_cycle']} B/cycle < "
                          f"{tgt_bpc}")
        if res["axi_read_busy"] < tgt_busy:
            misses.append(f"AXI read busy {res['axi_read_busy']:.1%} < {tgt_busy:.0%}")
        if max(res["latency_max_64"], res["latency_isolated"]) > tgt_lat:
            misses.append(f"latency {res['latency_max_64']} (64-codeword job worst), "
                          f"{res['latency_isolated']} (isolated) > {tgt_lat} cycles")
        res["targets_missed"] = misses
        for key, val in res.items():
            if key != "latency_all_64":
                env.logger.info(f"PERF {key}: {val}")
        env.logger.info(f"PERF latency per codeword: {res['latency_all_64']}")
        env.logger.info(f"PERF read latency {lat_set}: latency over the 64 codewords: minimum "
                        f"{res['latency_min_64']}, median {res['latency_median_64']}, maximum "
                        f"{res['latency_max_64']} cycles")
        with open(results_dir() / self.json_name, "w") as fh:
            json.dump(res, fh, indent=1)
        # The test memory's own check: no burst answered before the latency set, and with
        # RREADY high and no stalls at least one answered exactly then.
        if res["mem_read_latency_min"] != lat_set:
            raise AssertionError(f"test memory: copy-0 bursts answered "
                                 f"{res['mem_read_latency_min']} cycles after their AR at the "
                                 f"earliest, {lat_set} set")
        if misses:
            raise AssertionError(f"PERF TARGET MISSED at read latency {lat_set}: "
                                 + "; ".join(misses))


@pyuvm.test()
class DecPerfLat64Test(DecPerfTest):
    read_latency = 64
    json_name = "perf_dec_lat64.json"


@pyuvm.test()
class DecPerfLat128Test(DecPerfTest):
    read_latency = 128
    json_name = "perf_dec_lat128.json"
