"""Job rate of short jobs (enterprise, no backpressure, memory read latency 2 cycles with the
test memory's fixed read latency): 256 one-codeword RS(255,239) decode jobs, 32 on each of the
eight queues (weight 1 each), each codeword with 0..t random errors, all submitted while the
engine is disabled, then the engine enabled. A measurement, not a target of the
specification. Reported, over the window from the first data R handshake of any of the jobs to
the W handshake of the last completion entry written:
  * input bytes per cycle: 256 x 255 codeword bytes read / the window's cycles;
  * completions per 1,000 cycles: 256 / the window's cycles x 1,000;
and, for comparison, the same two figures over the window that ends at the last data W
handshake instead, AXI read busy over the first to last data R handshake, and the cycles with
RVALID high and RREADY low. The figures are printed and written to perf_job_rate.json in the
simulation's build folder. Every job completes once, in submission order within its queue, and
every byte, status record and completion entry is checked by the scoreboard, as in every test."""

import json

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.stimulus import decode_job
from model.top_model import PKGC

JOBS_PER_QUEUE = 32
RING = 64  # ring entries: every job of a queue fits in its SQ and its completion in its CQ


@pyuvm.test()
class DecJobRateTest(ErsBaseTest):
    budget_cycles = 1_000_000
    read_latency = 2

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        mon = env.monitor
        nq = env.params["N_QUEUES"]
        env.mem.set_read_latency(self.read_latency)
        await self.bring_up(queues=range(nq), sq_size=RING, cq_size=RING)
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239) or nq != 8:
            raise AssertionError("the job-rate case is RS(255,239) on eight queues")
        await env.drv.enable(False)
        jobs = []
        for q in range(nq):
            lst = [decode_job(env, q, (q << 8) | i, 0, [rng.randint(0, prof.t)])
                   for i in range(JOBS_PER_QUEUE)]
            await env.drv.submit(q, lst)
            jobs += lst
        rready_low0 = mon.rready_low
        t0 = mon.cycle
        await env.drv.enable(True)
        await self.finish()
        cwb = prof.cw_bytes
        srcs = sorted((j.src, j.src + cwb) for j in jobs)
        dsts = sorted((j.dst, j.dst + cwb) for j in jobs)

        def inside(beat, areas):
            return any(beat.lo < hi and beat.hi > lo for lo, hi in areas)

        data_r = [b for b in mon.r if b.cycle >= t0 and b.id == PKGC["RS_COPY0"]
                  and inside(b, srcs)]
        data_w = [b for b in mon.w if b.cycle >= t0 and b.id == PKGC["WC_DATA"]
                  and inside(b, dsts)]
        cpl_w = [b for b in mon.w if b.cycle >= t0 and b.id == PKGC["WC_CPL"]]
        if not data_r or not data_w or len(cpl_w) < len(jobs):
            raise AssertionError(f"{len(data_r)} data R, {len(data_w)} data W and "
                                 f"{len(cpl_w)} completion W beats seen for {len(jobs)} jobs")
        r0, r1 = data_r[0].cycle, data_r[-1].cycle
        win_cpl = cpl_w[-1].cycle - r0 + 1
        win_w = data_w[-1].cycle - r0 + 1
        in_bytes = len(jobs) * cwb
        res = {
            "read_latency": self.read_latency,
            "jobs": len(jobs),
            "queues": nq,
            "window": "first data R to last completion-entry W handshake",
            "window_cycles": win_cpl,
            "input_bytes_per_cycle": round(in_bytes / win_cpl, 3),
            "completions_per_1000_cycles": round(1000 * len(jobs) / win_cpl, 2),
            "window_to_last_data_w_cycles": win_w,
            "input_bytes_per_cycle_to_last_data_w": round(in_bytes / win_w, 3),
            "completions_per_1000_cycles_to_last_data_w": round(1000 * len(jobs) / win_w, 2),
            "r_window_cycles": r1 - r0 + 1,
            "axi_read_busy": round(sum(1 for b in mon.r if r0 <= b.cycle <= r1)
                                   / (r1 - r0 + 1), 4),
            "rready_low_cycles": mon.rready_low - rready_low0,
        }
        for key, val in res.items():
            env.logger.info(f"PERF {key}: {val}")
        with open(results_dir() / "perf_job_rate.json", "w") as fh:
            json.dump(res, fh, indent=1)
