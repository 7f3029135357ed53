"""reg_rst alone (register block chapter, "Hazards": it resets the AXI4-Lite side; an access in
flight, or held in the entries, is dropped with it; integration guide: a reset is held for at
least three cycles of the slower clock). Each case starts from both resets, identifies the
engine and enables it, makes a number of register accesses (counted on the port as answered
responses since the reset), the last of them one whose repetition would show: MON_CTRL = 1 (a
snapshot; MON_SNAP_COUNT counts them) or a write of SCRATCH. With nothing in flight, reg_rst_n
alone is held low for a number of reg_clk cycles; after its release the first access (its
ARVALID after the second rising reg_clk edge with reg_rst_n high, or later) is a read of
SCRATCH.

Expected in every case: that read answers OKAY with SCRATCH's value, the accesses after it answer
with their own data (ID, VERSION, a SCRATCH write and its read-back), and MON_SNAP_COUNT rose by
exactly the snapshots written: each access executed once. Cases: an odd and an even count of
accesses before the reset, the snapshot and a SCRATCH write as the last access, reset lengths of
3, 4, 5, 8 and 16 cycles, the first access 2, 3 or 40 edges after the release, and two cases
with core_clk slower than reg_clk (0.71x and 0.25x). Then accesses in flight at the reset (a
snapshot write and a read whose address handshake is taken when reg_rst_n falls): they are
dropped with the reset (the snapshot taken at most once) and the next access answers with its
own data. Last, with a queue configured, a reg_rst alone between two decode jobs: the
core-domain state is kept and the second job runs (scoreboard)."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, with_timeout

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.reg_checks import RegCheckError
from env.regmap import R, M, mbit
from env.stimulus import decode_job

# (accesses before the reset odd, last access, reg_clk cycles of reg_rst_n low, rising reg_clk
# edges with reg_rst_n high before the first access is issued)
CASES = [
    (True, "snap", 4, 2),
    (False, "snap", 4, 2),
    (True, "write", 4, 2),
    (False, "write", 4, 2),
    (True, "snap", 3, 2),
    (True, "snap", 5, 3),
    (True, "write", 8, 2),
    (True, "snap", 16, 2),
    (True, "write", 3, 40),
    (False, "snap", 5, 40),
]
# Core clock slower than the register clock (test_regs_clock_ratio's settings: core 0.71x and
# 0.25x): (core_clk period, reg_clk period, reg_clk phase) in ps, then a case as above, the
# reset held for at least three cycles of the slower clock.
RATIO_CASES = [
    ((14000, 10000, 0), (True, "snap", 5, 2)),
    ((40000, 10000, 2000), (True, "write", 12, 2)),
]
BOUND_NS = 40_000  # an access answered within 4,000 reg cycles, far above any crossing


class PortCount:
    """Responses answered on the AXI4-Lite port (B and R handshakes at rising reg_clk edges with
    reg_rst_n high), and the last rising edge of ARVALID."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.edges_high = 0
        self.arvalid_rise = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        prev_ar = 0
        while True:
            await RisingEdge(dut.reg_clk)
            if not dut.reg_rst_n.value:
                self.edges_high = 0
                prev_ar = 0
                continue
            self.edges_high += 1
            b = dut.s_axil_bvalid.value and dut.s_axil_bready.value
            r = dut.s_axil_rvalid.value and dut.s_axil_rready.value
            self.count += int(bool(b)) + int(bool(r))
            ar = int(dut.s_axil_arvalid.value)
            if ar and not prev_ar:
                self.arvalid_rise = self.edges_high
            prev_ar = ar


@pyuvm.test()
class RegResetAloneTest(ErsBaseTest):
    budget_cycles = 2_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        self.port = PortCount(env.dut)
        self.errs = []
        cases = [(self.idle_case, c) for c in CASES]
        cases += [(self.ratio_case, c) for c in RATIO_CASES]
        cases += [(self.inflight_case, (k, o)) for k in ("snap", "read") for o in (False, True)]
        cases += [(self.engine_case, ())]
        for case, args in cases:
            try:
                await case(*args)
            except AssertionError as exc:
                # An access not answered: the next case starts from both resets.
                self.fail(f"{case.__name__}{args}: {exc}")
        if self.errs:
            raise RegCheckError(f"{len(self.errs)} failure(s): " + "; ".join(self.errs[:12]))
        await self.finish()

    def fail(self, msg):
        """Record a failure and log it at once (a checker that stops the simulation may end
        the test before the summary)."""
        self.env.logger.error(msg)
        self.errs.append(msg)

    async def both_resets(self):
        env = self.env
        await env.clk.reset()
        env.drv.queues.clear()
        env.sb.resync()
        self.port.count = 0
        await env.drv.identify()
        for p in env.profiles:
            await env.drv.wait_profile_valid(p)
        await env.drv.enable()

    async def reg_reset(self, hold):
        """reg_rst_n alone low for `hold` reg_clk cycles, driven and released just after rising
        reg_clk edges; the AXI4-Lite manager is reset with it."""
        dut = self.env.dut
        await RisingEdge(dut.reg_clk)
        dut.reg_rst_n.value = 0
        await ClockCycles(dut.reg_clk, hold)
        dut.reg_rst_n.value = 1

    async def wait_edges_high(self, gap):
        """Return after the rising reg_clk edge before the `gap`-th one with reg_rst_n high:
        the manager drives ARVALID of a read issued now just after the `gap`-th edge."""
        dut = self.env.dut
        for _ in range(gap - 1):
            await RisingEdge(dut.reg_clk)

    async def bounded(self, what, waitable):
        try:
            return await with_timeout(waitable, BOUND_NS, "ns")
        except SimTimeoutError:
            raise AssertionError(f"{what} not answered within {BOUND_NS} ns") from None

    async def read_ok(self, addr):
        return await self.bounded(f"read 0x{addr:04x}", self.env.regs.read(addr))

    async def check_after(self, where, scratch, snaps_before, snaps_added, arvalid_after):
        """The accesses after a reg_rst: the first (SCRATCH) issued once `arvalid_after`
        rising edges with reg_rst_n high have passed."""
        env = self.env
        regs = env.regs
        self.port.arvalid_rise = None
        value, resp = await self.read_ok(R["ERS_R_SCRATCH"])
        rise = self.port.arvalid_rise
        if rise is None or rise <= arvalid_after:
            raise AssertionError(f"{where}: stimulus: ARVALID rose at edge {rise} after the "
                                 f"release, expected after edge {arvalid_after}")
        if resp != 0 or value != scratch:
            self.fail(f"{where}: first read after reg_rst (SCRATCH) answered resp {resp} "
                             f"data 0x{value:08x}, expected OKAY 0x{scratch:08x}")
        expect = [(R["ERS_R_ID"], R["ERS_ID_VALUE"], "ID"),
                  (R["ERS_R_VERSION"], R["ERS_VERSION_VALUE"], "VERSION")]
        for addr, want, name in expect:
            value, resp = await self.read_ok(addr)
            if resp != 0 or value != want:
                self.fail(f"{where}: {name} answered resp {resp} data 0x{value:08x}, "
                                 f"expected OKAY 0x{want:08x}")
        v = env.rng.getrandbits(32)
        resp = await self.bounded("SCRATCH write", regs.write(R["ERS_R_SCRATCH"], v))
        got, resp2 = await self.read_ok(R["ERS_R_SCRATCH"])
        if resp != 0 or resp2 != 0 or got != v:
            self.fail(f"{where}: SCRATCH write 0x{v:08x} (resp {resp}) read back "
                             f"0x{got:08x} (resp {resp2})")
        snaps, resp = await self.read_ok(M["R_MON_SNAP_COUNT"])
        if resp != 0 or snaps - snaps_before not in snaps_added:
            self.fail(f"{where}: MON_SNAP_COUNT rose by {snaps - snaps_before} (resp "
                             f"{resp}), expected {' or '.join(map(str, snaps_added))}")

    async def idle_case(self, odd, last, hold, gap, where=""):
        env = self.env
        regs = env.regs
        where += (f"{'odd' if odd else 'even'} count, last access "
                 f"{'MON_CTRL = 1' if last == 'snap' else 'SCRATCH write'}, reg_rst_n low "
                 f"{hold} cycles, access {gap} edges after the release")
        env.logger.info(f"case: {where}")
        await self.both_resets()
        scratch = env.rng.getrandbits(32)
        await regs.wr(R["ERS_R_SCRATCH"], scratch)
        snaps_before = await regs.rd(M["R_MON_SNAP_COUNT"])
        # The last access makes the count odd or even.
        if (self.port.count + 1) % 2 != int(odd):
            await regs.rd(R["ERS_R_ID"])
        if last == "snap":
            await regs.wr(M["R_MON_CTRL"], mbit("MON_SNAP_BIT"))
            added = 1
        else:
            scratch = env.rng.getrandbits(32)
            await regs.wr(R["ERS_R_SCRATCH"], scratch)
            added = 0
        await ClockCycles(env.dut.reg_clk, 2)
        if self.port.count % 2 != int(odd):
            raise AssertionError(f"{where}: stimulus: {self.port.count} accesses answered")
        # Nothing in flight: the last response has been taken; the core side is idle.
        await ClockCycles(env.dut.reg_clk, 20)
        await self.reg_reset(hold)
        await self.wait_edges_high(gap)
        await self.check_after(where, scratch, snaps_before, (added,), gap)

    async def ratio_case(self, clocks, case):
        """An idle case at other clock periods; the nominal clocks again after it."""
        env = self.env
        env.logger.info(f"clocks: core {clocks[0]} ps, reg {clocks[1]} ps, phase {clocks[2]} ps")
        await env.clk.start(*clocks)
        try:
            await self.idle_case(*case, where=f"core {clocks[0]} ps, reg {clocks[1]} ps: ")
        finally:
            await env.clk.start()

    async def inflight_case(self, kind, odd):
        """An access whose address handshake is taken at the edge where reg_rst_n falls, then
        held low for four cycles, with an odd or even count of accesses (the access included)
        since both resets: the access is dropped (its operation flushed by the manager); the
        snapshot is taken at most once; the next access answers with its own data."""
        env = self.env
        dut = env.dut
        regs = env.regs
        where = (f"{'MON_CTRL = 1' if kind == 'snap' else 'SCRATCH read'} in flight at reg_rst, "
                 f"{'odd' if odd else 'even'} count")
        env.logger.info(f"case: {where}")
        await self.both_resets()
        scratch = env.rng.getrandbits(32)
        await regs.wr(R["ERS_R_SCRATCH"], scratch)
        snaps_before = await regs.rd(M["R_MON_SNAP_COUNT"])
        if (self.port.count + 1) % 2 != int(odd):
            await regs.rd(R["ERS_R_ID"])
        if kind == "snap":
            data = mbit("MON_SNAP_BIT").to_bytes(4, "little")
            task = cocotb.start_soon(regs.master.write(M["R_MON_CTRL"], data))
            valid, ready = dut.s_axil_awvalid, dut.s_axil_awready
        else:
            task = cocotb.start_soon(regs.master.read(R["ERS_R_SCRATCH"], 4))
            valid, ready = dut.s_axil_arvalid, dut.s_axil_arready
        while True:
            await RisingEdge(dut.reg_clk)
            if valid.value and ready.value:
                break
        # The handshake is at this edge: the access is crossing when reg_rst_n falls.
        dut.reg_rst_n.value = 0
        await ClockCycles(dut.reg_clk, 4)
        dut.reg_rst_n.value = 1
        await self.bounded(f"{where}: the flushed access", task)
        await self.wait_edges_high(2)
        await self.check_after(where, scratch, snaps_before,
                               (0, 1) if kind == "snap" else (0,), 2)

    async def engine_case(self):
        """reg_rst alone between two decode jobs: the queue, the engine's enable and SCRATCH
        are core-domain state and are kept; the second job runs."""
        env = self.env
        regs = env.regs
        where = "reg_rst between decode jobs"
        env.logger.info(f"case: {where}")
        await env.clk.reset()
        env.drv.queues.clear()
        env.sb.resync()
        self.port.count = 0
        await self.bring_up()
        await self.run_jobs(0, [decode_job(env, 0, 0x1A0, 0, [1])])
        scratch = env.rng.getrandbits(32)
        await regs.wr(R["ERS_R_SCRATCH"], scratch)
        snaps_before = await regs.rd(M["R_MON_SNAP_COUNT"])
        if self.port.count % 2:
            await regs.rd(R["ERS_R_ID"])  # an odd count with the snapshot
        await regs.wr(M["R_MON_CTRL"], mbit("MON_SNAP_BIT"))
        await ClockCycles(env.dut.reg_clk, 20)
        await self.reg_reset(4)
        await self.wait_edges_high(2)
        await self.check_after(where, scratch, snaps_before, (1,), 2)
        await self.run_jobs(0, [decode_job(env, 0, 0x1A1, 0, [2])])
