"""reg_rst alone during an access, aimed at the dropped answer (register block chapter,
"Hazards": an access in flight is dropped with reg_rst alone; one whose request reached the core
domain before the reset was seen there is executed once and its answer dropped; one whose request
had not reached it is never executed; the first access after the release is executed once and
answered with its own data; AWREADY, WREADY and ARREADY high and BVALID and RVALID low from the
second rising reg_clk edge with reg_rst_n low; integration guide: either reset is held for at
least three cycles of the slower clock, and no AXI4-Lite VALID rises before the second rising
reg_clk edge with reg_rst_n high).

At each clock setting (core_clk 5x and 1.67x faster than reg_clk, 0.71x and 0.25x of it), after
both resets, a queue set up and a decode job submitted, one attempt per offset and kind: the
access is issued alone, and reg_rst_n falls a number of reg_clk or of core_clk rising edges after
the reg_clk edge of its last request handshake (0 up to past the access's round trip, about three
core cycles in, the owner's answer and three reg cycles back: ten cycles of each clock), for the
minimum hold (three cycles of the slower clock, released just after a reg_clk edge). Kinds: a
write to SCRATCH of a value that it has never held, a snapshot (MON_CTRL = 1), a read of VERSION.
The first access after the release (VALID just after the second or third edge with reg_rst_n
high) is a read of ID, a read of SCRATCH or a write of a new SCRATCH value, in turn; then SCRATCH
and MON_SNAP_COUNT are read.

Expected, from the port: an access that was not answered (no B or R handshake before reg_rst_n
fell) gets no answer afterwards: BVALID and RVALID never high with no access of theirs in
flight; the first access after the release answers OKAY with its own data (ID; SCRATCH the old
value or the dropped write's, and then unchanged; a written value read back: the dropped write
never executed after it); SCRATCH holds the old value or the dropped write's (the write answered
before the reset: its value), and MON_SNAP_COUNT rises by at most one for a dropped snapshot,
exactly one for an answered one, none for the other kinds. An attempt reaches the dropped answer
when its write or snapshot took effect although its B was never given; at every clock setting,
the SCRATCH writes and the snapshots each reach it at least once. The core domain keeps running:
the job submitted before the sweep and one submitted after it complete (scoreboard)."""

import math

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.reg_agent import OKAY
from env.reg_checks import RegCheckError
from env.regmap import R, M, mbit
from env.stimulus import decode_job

# (core_clk period, reg_clk period, reg_clk phase) in ps: core faster (5x, 1.67x) and slower
# (0.71x, 0.25x) than reg_clk (the clock ratio test's settings); the nominal clocks last, so
# that the test ends on them.
SETTINGS = [
    (40000, 10000, 2000),
    (14000, 10000, 0),
    (6000, 10000, 0),
    (2000, 10000, 0),
]
KINDS = ("scratch", "snap", "read")
FIRSTS = ("rd_id", "rd_scratch", "wr_scratch")
BOUND_NS = 40_000  # an access answered within 4,000 reg cycles, far above any crossing
START_EDGES = 1_000  # reg_clk edges within which an issued access is taken


class PortWatch:
    """The AXI4-Lite port sampled at every rising reg_clk edge: B and R handshakes with
    reg_rst_n high (answers), the accesses in flight (a write once both AW and W are taken), the
    edge (counted from the release) of the first VALID after a release, and these rule breaks:
    BVALID or RVALID high with no access of theirs in flight; from the third rising edge with
    reg_rst_n low (the outputs after the second one), BVALID or RVALID high or a READY low."""

    def __init__(self, dut):
        self.dut = dut
        self.answers = 0
        self.high = 0
        self.low = 0
        self.first_valid = None
        self.errors = []
        self._clear()
        cocotb.start_soon(self._run())

    def _clear(self):
        self.aw_taken = 0
        self.w_taken = 0
        self.wr_open = 0
        self.rd_open = 0

    def _error(self, msg):
        if len(self.errors) < 16:
            self.errors.append(msg)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.reg_clk)
            bvalid = int(dut.s_axil_bvalid.value)
            rvalid = int(dut.s_axil_rvalid.value)
            if not dut.reg_rst_n.value:
                self.low += 1
                self.high = 0
                self.first_valid = None
                self._clear()
                readys = (int(dut.s_axil_awready.value), int(dut.s_axil_wready.value),
                          int(dut.s_axil_arready.value))
                if self.low >= 3 and (bvalid or rvalid or readys != (1, 1, 1)):
                    self._error(f"edge {self.low} with reg_rst_n low: BVALID {bvalid} RVALID "
                                f"{rvalid}, AWREADY WREADY ARREADY {readys}")
                continue
            self.low = 0
            self.high += 1
            if bvalid and not self.wr_open:
                self._error(f"BVALID at edge {self.high} after the release, no write in flight")
            if rvalid and not self.rd_open:
                self._error(f"RVALID at edge {self.high} after the release, no read in flight")
            if bvalid and dut.s_axil_bready.value:
                self.answers += 1
                self.wr_open -= 1
            if rvalid and dut.s_axil_rready.value:
                self.answers += 1
                self.rd_open -= 1
            self.aw_taken += int(dut.s_axil_awvalid.value and dut.s_axil_awready.value)
            self.w_taken += int(dut.s_axil_wvalid.value and dut.s_axil_wready.value)
            pairs = min(self.aw_taken, self.w_taken)
            self.aw_taken -= pairs
            self.w_taken -= pairs
            self.wr_open += pairs
            self.rd_open += int(dut.s_axil_arvalid.value and dut.s_axil_arready.value)
            valid = (dut.s_axil_awvalid.value or dut.s_axil_wvalid.value
                     or dut.s_axil_arvalid.value)
            if self.first_valid is None and valid:
                self.first_valid = self.high


def offsets(core_ps, reg_ps):
    """Reset offsets after the access's last request handshake: (clock, edges), from 0 to past
    the round trip (ten cycles of each clock) in each clock."""
    trip = 10 * core_ps + 10 * reg_ps
    out = [("reg", d) for d in range(math.ceil(trip / reg_ps) + 1)]
    out += [("core", d) for d in range(1, math.ceil(trip / core_ps) + 1)]
    return out


@pyuvm.test()
class RegResetDroppedTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        self.watch = PortWatch(env.dut)
        self.errs = []
        self.used = {R["ERS_ID_VALUE"], R["ERS_VERSION_VALUE"], 0}
        self.tag = 0x1C0
        summary = []
        for setting in SETTINGS:
            counts = await self.sweep(setting)
            summary.append((setting, counts))
            reached = {k: counts[k]["reached"] for k in ("scratch", "snap")}
            for kind, n in reached.items():
                if not n:
                    self.fail(f"core {setting[0]} ps, reg {setting[1]} ps: no {kind} attempt "
                              f"reached the dropped answer ({counts[kind]})")
        for setting, counts in summary:
            env.logger.info(f"core {setting[0]} ps, reg {setting[1]} ps: " + "; ".join(
                f"{k} {c['attempts']} attempts: {c['answered']} answered, {c['reached']} "
                f"dropped and executed, {c['dropped']} dropped and not executed, {c['unseen']} "
                f"dropped, effect not seen" for k, c in counts.items()))
        total = sum(c[k]["reached"] for _, c in summary for k in c)
        env.logger.info(f"attempts that reached the dropped answer: {total}")
        if self.errs:
            raise RegCheckError(f"{len(self.errs)} failure(s): " + "; ".join(self.errs[:12]))
        await self.finish()

    def fail(self, msg):
        """Record a failure and log it at once (a checker that stops the simulation may end
        the test before the summary)."""
        self.env.logger.error(msg)
        self.errs.append(msg)

    def fresh(self):
        """A 32-bit value that SCRATCH has never held and that no other read answers here."""
        while True:
            v = self.env.rng.getrandbits(32)
            if v not in self.used:
                self.used.add(v)
                return v

    def next_tag(self):
        self.tag += 1
        return self.tag

    async def bounded(self, what, waitable):
        try:
            return await with_timeout(waitable, BOUND_NS, "ns")
        except SimTimeoutError:
            raise AssertionError(f"{what} not answered within {BOUND_NS} ns") from None

    async def sweep(self, setting):
        env = self.env
        regs = env.regs
        core_ps, reg_ps, phase = setting
        where = f"core {core_ps} ps, reg {reg_ps} ps"
        env.logger.info(f"clock setting: {where}, phase {phase} ps")
        await env.clk.start(core_ps, reg_ps, phase)
        await env.clk.reset()
        env.drv.queues.clear()
        env.sb.resync()
        await self.bring_up()
        # A job in the core domain while the sweep resets the register side.
        await env.drv.submit(0, [decode_job(env, 0, self.next_tag(), 0, [1, 2, 0, 1])])
        self.scratch = self.fresh()
        await regs.wr(R["ERS_R_SCRATCH"], self.scratch)
        self.snaps = await regs.rd(M["R_MON_SNAP_COUNT"])
        self.watch.errors.clear()
        counts = {k: dict(attempts=0, answered=0, reached=0, dropped=0, unseen=0) for k in KINDS}
        n = 0
        for i, (clock, d) in enumerate(offsets(core_ps, reg_ps)):
            for k, kind in enumerate(KINDS):
                first = FIRSTS[(i + k) % len(FIRSTS)]
                gap = 3 if n % 5 == 4 else 2
                n += 1
                tag = f"{where}: {kind} access, reg_rst_n {d} {clock}_clk edges after it, " \
                      f"then {first} {gap} edges after the release"
                try:
                    outcome = await self.attempt(setting, kind, clock, d, first, gap, tag)
                except AssertionError as exc:
                    self.fail(f"{tag}: {exc}")
                    return counts
                counts[kind]["attempts"] += 1
                counts[kind][outcome] += 1
        # Nothing executes late: MON_SNAP_COUNT and SCRATCH unchanged a while after the sweep.
        await ClockCycles(env.dut.reg_clk, 50)
        snaps = await regs.rd(M["R_MON_SNAP_COUNT"])
        scratch = await regs.rd(R["ERS_R_SCRATCH"])
        if snaps != self.snaps or scratch != self.scratch:
            self.fail(f"{where}: after the sweep MON_SNAP_COUNT {snaps} SCRATCH 0x{scratch:08x}, "
                      f"expected {self.snaps} 0x{self.scratch:08x}")
        # The core domain kept running: the job submitted before the sweep and a new one.
        await env.drv.run_until_done([0])
        await self.run_jobs(0, [decode_job(env, 0, self.next_tag(), 0, [2, 1])])
        return counts

    async def aim_reset(self, kind, clock, d):
        """Issue the access alone; reg_rst_n low `d` rising edges of `clock` after the reg_clk
        edge of its last request handshake. Returns the access's task."""
        dut = self.env.dut
        master = self.env.regs.master
        if kind == "scratch":
            data = self.value.to_bytes(4, "little")
            task = cocotb.start_soon(master.write(R["ERS_R_SCRATCH"], data))
        elif kind == "snap":
            data = mbit("MON_SNAP_BIT").to_bytes(4, "little")
            task = cocotb.start_soon(master.write(M["R_MON_CTRL"], data))
        else:
            task = cocotb.start_soon(master.read(R["ERS_R_VERSION"], 4))
        aw = w = kind == "read"
        ar = kind != "read"
        for _ in range(START_EDGES):
            await RisingEdge(dut.reg_clk)
            aw = aw or bool(dut.s_axil_awvalid.value and dut.s_axil_awready.value)
            w = w or bool(dut.s_axil_wvalid.value and dut.s_axil_wready.value)
            ar = ar or bool(dut.s_axil_arvalid.value and dut.s_axil_arready.value)
            if aw and w and ar:
                break
        else:
            raise AssertionError(f"stimulus: the access not taken within {START_EDGES} edges")
        edge = dut.reg_clk if clock == "reg" else dut.core_clk
        for _ in range(d):
            await RisingEdge(edge)
        dut.reg_rst_n.value = 0
        return task

    async def attempt(self, setting, kind, clock, d, first, gap, where):
        """One access cut by reg_rst alone, the first access after it and the checks. Returns
        "answered", "reached" (not answered, executed), "dropped" (not answered, not executed)
        or "unseen" (not answered; a read, or a SCRATCH write followed by another)."""
        env = self.env
        dut = env.dut
        regs = env.regs
        watch = self.watch
        core_ps, reg_ps, _ = setting
        slow_ps = max(core_ps, reg_ps)
        self.value = self.fresh()
        for msg in watch.errors:
            self.fail(f"before {where}: {msg}")
        watch.errors.clear()
        answers = watch.answers
        task = await self.aim_reset(kind, clock, d)
        # The minimum hold: three cycles of the slower clock, released after a reg_clk edge.
        await Timer(3 * slow_ps, "ps")
        await RisingEdge(dut.reg_clk)
        dut.reg_rst_n.value = 1
        released = get_sim_time("ns")
        res = await self.bounded("the cut access's manager operation", task)
        answered = watch.answers - answers
        if answered > 1:
            raise AssertionError(f"{answered} answers on the port for one access")
        if res is not None and not answered:
            raise AssertionError("the manager took an answer that the port did not give")
        if answered and res is not None:
            if int(res.resp) != OKAY:
                self.fail(f"{where}: the access answered before the reset, resp {int(res.resp)}")
            if kind == "read" and int.from_bytes(res.data, "little") != R["ERS_VERSION_VALUE"]:
                self.fail(f"{where}: VERSION answered 0x{int.from_bytes(res.data, 'little'):08x}"
                          f" before the reset")
        # The first access after the release, its VALID after edge `gap` with reg_rst_n high.
        for _ in range(gap - 1):
            await RisingEdge(dut.reg_clk)
        expect_scratch = {self.value} if kind == "scratch" and answered else (
            {self.scratch, self.value} if kind == "scratch" else {self.scratch})
        after = 0
        if first == "wr_scratch":
            w = self.fresh()
            resp = await self.bounded("the first access (SCRATCH write)",
                                      regs.write(R["ERS_R_SCRATCH"], w))
            after += 1
            if resp != OKAY:
                self.fail(f"{where}: first access after the release, SCRATCH write, resp {resp}")
            expect_scratch = {w}
        else:
            addr = R["ERS_R_ID"] if first == "rd_id" else R["ERS_R_SCRATCH"]
            value, resp = await self.bounded(f"the first access (read 0x{addr:04x})",
                                             regs.read(addr))
            after += 1
            ok = value == R["ERS_ID_VALUE"] if first == "rd_id" else value in expect_scratch
            if resp != OKAY or not ok:
                self.fail(f"{where}: first access after the release, read 0x{addr:04x}, "
                          f"answered resp {resp} data 0x{value:08x}")
            if first == "rd_scratch" and value in expect_scratch:
                expect_scratch = {value}
        rise = watch.first_valid
        if rise is None or rise <= 2:
            raise AssertionError(f"stimulus: VALID at edge {rise} after the release")
        scratch, resp = await self.bounded("SCRATCH read", regs.read(R["ERS_R_SCRATCH"]))
        snaps, resp2 = await self.bounded("MON_SNAP_COUNT read",
                                          regs.read(M["R_MON_SNAP_COUNT"]))
        after += 2
        await RisingEdge(dut.reg_clk)  # the last handshake's edge counted by the watch
        if resp != OKAY or scratch not in expect_scratch:
            self.fail(f"{where}: SCRATCH 0x{scratch:08x} (resp {resp}), expected one of "
                      + ", ".join(f"0x{v:08x}" for v in sorted(expect_scratch)))
        rise_snap = (snaps - self.snaps) & 0xFFFFFFFF
        allowed = ({1} if answered else {0, 1}) if kind == "snap" else {0}
        if resp2 != OKAY or rise_snap not in allowed:
            self.fail(f"{where}: MON_SNAP_COUNT rose by {rise_snap} (resp {resp2}), expected "
                      + " or ".join(map(str, sorted(allowed))))
        if watch.answers - answers != answered + after:
            self.fail(f"{where}: {watch.answers - answers} answers on the port for "
                      f"{answered} before the reset and {after} after it")
        for msg in watch.errors:
            self.fail(f"{where}: {msg}")
        executed = None
        if kind == "scratch" and first != "wr_scratch":
            executed = scratch == self.value
        elif kind == "snap":
            executed = rise_snap == 1
        self.scratch = scratch
        self.snaps = snaps
        env.logger.debug(f"{where}: answered {answered}, executed {executed}, released at "
                         f"{released} ns")
        if answered:
            return "answered"
        if executed is None:
            return "unseen"
        return "reached" if executed else "dropped"
