"""Counter snapshot-and-clear racing increments: under full-rate traffic (back-to-back decode
jobs of RS(255,239), boot RS(255,247), with 0..t errors and some uncorrectable codewords, and an
encode job, no AXI stalls) MON_CTRL.SNAP is written at random cycles, and after each snapshot
the event counters, the histogram and CYCLES are read. With the register clock at the core
clock's rate (a ratio the crossing supports) the periods are a few hundred cycles, so most
snapshots land while R beats and decisions are counted; every period is read before the next
snapshot. Checked:
  * the sum over every period of each counter equals the model's total exactly (no event lost
    or counted twice), AXI beats from the AXI monitor;
  * in every period CW_DECODED = sum(HIST) + HIST_UNC and HIST_UNC = the sum of the UNC_*
    counters (a decision counts in one period only, in all its counters);
  * CYCLES of every period lies within the bounds of its two snapshot writes, and their sum
    within the bounds of the first and last;
  * MON_SNAP_COUNT advanced by the number of snapshots;
  * at least three snapshots fell inside the traffic (R beats counted on both sides)."""

import cocotb
import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.regmap import M
from env.stimulus import decode_job, encode_job
from model.dbg_model import UNC_COUNTER, CounterModel, check_counter_identities


class SnapshotCheckError(AssertionError):
    pass


@pyuvm.test()
class DbgSnapshotTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        await fast_registers(env)
        await self.bring_up(queues=(0,), sq_size=16, cq_size=16)
        mon = MonitorAccess(env)
        t_max = env.params["T_MAX"]
        prof = env.profiles[0]
        t = prof.t
        big = env.params["P"] >= 16
        sizes = [48, 48, 32, 24] if big else [12, 10, 8]

        def errors(n):
            return [t + 1 if rng.random() < 1 / 12 else rng.randint(0, t) for _ in range(n)]

        jobs = [decode_job(env, 0, 0xE100 + i, 0, errors(n), 0, 0) for i, n in enumerate(sizes)]
        jobs.insert(2, encode_job(env, 0, 0xE1F0, 0, 8 if big else 3))
        model = CounterModel(t_max)
        for j in jobs:
            model.add_job(j)
        names = (["CYCLES", "CW_DECODED", "CW_ENCODED", "SYM_CORRECTED", "ERASURES",
                  "RD_BEATS", "WR_BEATS"] + list(UNC_COUNTER.values()) + model.hist_names())
        count0 = await mon.rd(M["R_MON_SNAP_COUNT"])
        snaps = [await mon.snap()]
        periods = []
        await env.drv.submit(0, jobs)
        drv_task = cocotb.start_soon(env.drv.run_until_done([0], interval=150))
        while not drv_task.done():
            # Random waits; 0 puts the next snapshot right behind the previous period's
            # reads.
            await env.clk.core_cycles(rng.choice((0, 0, 1, 3, 7, 20, 60, 150)))
            snaps.append(await mon.snap())
            periods.append(await mon.read_counters(names))
        await drv_task
        await env.clk.core_cycles(100)
        snaps.append(await mon.snap())
        periods.append(await mon.read_counters(names))
        model.add_axi(env.monitor, snaps[0][0], snaps[-1][1])
        errs = []
        total = {n: sum(p[n] for p in periods) for n in names}
        for n, v in model.expected(names[1:]).items():
            if total[n] != v:
                errs.append(f"{n}: sum over {len(periods)} periods {total[n]}, model {v}")
        for i, p in enumerate(periods):
            for e in check_counter_identities(p, t_max):
                errs.append(f"period {i}: {e}")
            lo = snaps[i + 1][0] - snaps[i][1]
            hi = snaps[i + 1][1] - snaps[i][0]
            if not lo <= p["CYCLES"] <= hi:
                errs.append(f"period {i}: CYCLES {p['CYCLES']}, expected {lo}..{hi}")
        lo = snaps[-1][0] - snaps[0][1]
        hi = snaps[-1][1] - snaps[0][0]
        if not lo <= total["CYCLES"] <= hi:
            errs.append(f"sum of CYCLES {total['CYCLES']}, expected {lo}..{hi}")
        count1 = await mon.rd(M["R_MON_SNAP_COUNT"])
        if (count1 - count0) % (1 << 32) != len(snaps):
            errs.append(f"MON_SNAP_COUNT advanced by {count1 - count0}, {len(snaps)} snapshots")
        racing = sum(1 for a, b in zip(periods, periods[1:]) if a["RD_BEATS"] and b["RD_BEATS"])
        if racing < 3:
            errs.append(f"only {racing} snapshots inside the traffic")
        env.logger.info(f"{len(snaps)} snapshots, {racing} inside the traffic; totals {total}")
        if errs:
            raise SnapshotCheckError("; ".join(errs[:16]))
        await self.finish()
        await normal_clocks(env)
