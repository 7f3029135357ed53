"""Encode throughput of RS(255,239) (no backpressure), as the specification's targets table measures
it: codeword bytes written / cycles from the job's first to its last data W handshake, over a
64-codeword job (the configuration's target, env.perf.TARGETS: >= 15 B/cycle in enterprise, >= 30
in wide), at a memory read latency of 2 cycles (EncPerfTest) and 128 cycles (EncPerfLat128Test),
set with the test memory's fixed read latency (AR handshake to first R handshake, every burst,
pipelined). Also reported: the cycles from the first data R to the first data W handshake, and
the W beats with a partial strobe. The figures are printed and written to perf_enc.json (latency
2) or perf_enc_lat128.json in the simulation's build folder; a missed target fails the test after
the figures are written; wrong data always fails."""

import json

import pyuvm

from env.base_test import ErsBaseTest
from env.config import ENCODE_UNITS, require_units, results_dir
from env.perf import target
from env.stimulus import encode_job
from model.top_model import PKGC

COUNT = 64


def w_figures(env, job):
    mon = env.monitor
    nb = env.params["AXI_DW"] // 8
    lo, hi = job.dst, job.dst + job.desc.count * job.prof.cw_bytes
    wbeats = [b for b in mon.w if b.id == PKGC["WC_DATA"] and b.lo < hi and b.hi > lo]
    rbeats = [b for b in mon.r if b.id == PKGC["RS_COPY0"]
              and b.lo < job.src + job.desc.count * job.prof.msg_bytes and b.hi > job.src]
    if not wbeats or not rbeats:
        raise AssertionError(f"job 0x{job.tag:04x}: no data R or W beats seen")
    first, last = wbeats[0].cycle, wbeats[-1].cycle
    cycles = last - first + 1
    partial = sum(1 for b in wbeats if b.strb != (1 << nb) - 1)
    return {"bytes_per_cycle": job.desc.count * job.prof.cw_bytes / cycles,
            "w_window_cycles": cycles, "w_beats": len(wbeats), "w_partial_beats": partial,
            "first_r_to_first_w": first - rbeats[0].cycle}


@pyuvm.test()
class EncPerfTest(ErsBaseTest):
    budget_cycles = 600_000
    read_latency = 2
    json_name = "perf_enc.json"

    async def body(self):
        require_units(*ENCODE_UNITS)
        env = self.env
        tgt_bpc = target(env, "enc_bpc")
        env.mem.set_read_latency(self.read_latency)
        await self.bring_up()
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the encode target is specified for RS(255,239)")
        job = encode_job(env, 0, 0x800, 0, COUNT, 0, 0)
        await env.drv.submit(0, [job])
        await env.drv.run_until_done([0], interval=100)
        fig = w_figures(env, job)
        await self.finish()
        res = {"read_latency": self.read_latency,
               "encode_bytes_per_cycle": round(fig["bytes_per_cycle"], 3)}
        res.update({k: v for k, v in fig.items() if k != "bytes_per_cycle"})
        misses = []
        if res["encode_bytes_per_cycle"] < tgt_bpc:
            misses.append(f"encode {res['encode_bytes_per_cycle']} B/cycle < {tgt_bpc}")
        res["targets_missed"] = misses
        for key, val in res.items():
            env.logger.info(f"PERF {key}: {val}")
        with open(results_dir() / self.json_name, "w") as fh:
            json.dump(res, fh, indent=1)
        if misses:
            raise AssertionError(f"PERF TARGET MISSED at read latency {self.read_latency}: "
                                 + "; ".join(misses))


@pyuvm.test()
class EncPerfLat128Test(EncPerfTest):
    read_latency = 128
    json_name = "perf_enc_lat128.json"
