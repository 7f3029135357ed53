"""Decode throughput with the monitor running: the 64-codeword RS(255,239) job of the decode
performance test (at most 8 errors per codeword, no stalls) is run twice on the same data: once
with the trace disabled, once with every trace event recorded (wrap mode), snapshots of the
counters taken at random cycles during the job, and injection and halt disarmed (the counters
always run). The second run must take no more cycles between its first and last data R handshake
than the first (two cycles of alignment allowed), its read busy must be the same within 0.5 %,
and both must write the same correct data (scoreboard). The trace must have recorded the job's
events (its decisions) and the counters its codewords. Both runs must also meet the
specification's decode targets (the configuration's, env.perf.TARGETS: enterprise at least 14
input bytes per cycle and AXI read busy at least 85 %, measured as the decode performance test
measures them): a missed target fails the test. Figures are printed and written to perf_dbg.json."""

import copy
import json

import cocotb
import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units, results_dir
from env.dbg_access import MonitorAccess
from env.perf import target
from env.stimulus import decode_job
from model.dbg_model import TEV
from model.top_model import PKGC


class MonitorPerfError(AssertionError):
    pass


def figures(env, job, after):
    """Input bytes per cycle and read busy over the job's first to last copy-0 R handshake
    (the decode performance test's definition), from cycle `after` on."""
    mon = env.monitor
    lo, hi = job.src, job.src + job.desc.count * job.prof.cw_bytes
    beats = [b for b in mon.r if b.id == PKGC["RS_COPY0"] and b.lo < hi and b.hi > lo
             and b.cycle >= after]
    first, last = beats[0].cycle, beats[-1].cycle
    cycles = last - first + 1
    busy = sum(1 for b in mon.r if first <= b.cycle <= last) / cycles
    return {"bytes_per_cycle": job.desc.count * job.prof.cw_bytes / cycles, "read_busy": busy,
            "cycles": cycles}


@pyuvm.test()
class DbgPerfTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        await self.bring_up()
        mon = MonitorAccess(env)
        prof = env.profiles[0]
        if (prof.n, prof.k) != (255, 239):
            raise AssertionError("the performance targets are specified for RS(255,239)")
        base = decode_job(env, 0, 0x900, 0, [rng.randint(0, 8) for _ in range(64)], 0, 0)
        await mon.trace_ctrl(enable=False)
        t_off = env.monitor.cycle
        await env.drv.submit(0, [base])
        await env.drv.run_until_done([0], interval=100)
        off = figures(env, base, t_off)
        await env.clk.core_cycles(500)
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True)
        await mon.snap()
        second = copy.copy(base)
        second.desc = copy.copy(base.desc)
        second.desc.tag = second.tag = 0x901
        t_on = env.monitor.cycle
        await env.drv.submit(0, [second])
        done = cocotb.start_soon(env.drv.run_until_done([0], interval=100))
        snaps = 0
        while not done.done():
            await env.clk.core_cycles(rng.randint(20, 300))
            await mon.snap()
            snaps += 1
        await done
        on = figures(env, second, t_on)
        await mon.snap()
        st = await mon.trace_status()
        await self.finish()
        res = {"cycles_trace_off": off["cycles"], "cycles_trace_on": on["cycles"],
               "bytes_per_cycle_trace_off": round(off["bytes_per_cycle"], 3),
               "bytes_per_cycle_trace_on": round(on["bytes_per_cycle"], 3),
               "read_busy_trace_off": round(off["read_busy"], 4),
               "read_busy_trace_on": round(on["read_busy"], 4),
               "snapshots_during_job": snaps, "trace_entries": st["ptr"]}
        for key, val in res.items():
            env.logger.info(f"PERF {key}: {val}")
        with open(results_dir() / "perf_dbg.json", "w") as fh:
            json.dump(res, fh, indent=1)
        errs = []
        if on["cycles"] > off["cycles"] + 2:
            errs.append(f"with the monitor running the job took {on['cycles']} cycles, "
                        f"{off['cycles']} without")
        if on["read_busy"] < off["read_busy"] - 0.005:
            errs.append(f"read busy {on['read_busy']:.3f} with the monitor, "
                        f"{off['read_busy']:.3f} without")
        tgt_bpc, tgt_busy = target(env, "dec_bpc"), target(env, "dec_busy")
        for name, fig in (("trace off", off), ("trace on", on)):
            if fig["bytes_per_cycle"] < tgt_bpc:
                errs.append(f"PERF TARGET MISSED ({name}): decode input "
                            f"{fig['bytes_per_cycle']:.3f} B/cycle < {tgt_bpc}")
            if fig["read_busy"] < tgt_busy:
                errs.append(f"PERF TARGET MISSED ({name}): AXI read busy "
                            f"{fig['read_busy']:.1%} < {tgt_busy:.0%}")
        if st["ptr"] < 64 and not st["wrapped"]:
            errs.append(f"trace holds {st['ptr']} entries for a 64-codeword job")
        last = await mon.read_entry((st["ptr"] - 1) % env.params["TRACE_DEPTH"])
        if last.tag != 0x901 or last.type not in (TEV["COMPLETION"], TEV["CW_DECISION"]):
            errs.append(f"last trace entry {last.describe()}: not the job's")
        if errs:
            raise MonitorPerfError("; ".join(errs))
