"""ers_cdc_handshake: transfers from the source to the destination domain at several clock
ratios and phases (equal clocks in phase and shifted, fast-to-slow, slow-to-fast, unrelated
periods), with random gaps on the source side. Every transfer must be delivered exactly once,
in order, as a one-cycle dst_valid pulse with its data; the figure gives source cycles per
transfer."""

import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from pyuvm import uvm_test

from unit.lib.unit_test_base import Scope

# (source period, destination period, destination start delay), ns
RATIOS = [(10, 10, 0), (10, 10, 3), (10, 10, 7), (4, 10, 1), (10, 4, 2), (7, 11, 5),
          (10, 23, 9), (23, 6, 4)]


@pyuvm.test()
class CdcRatiosTest(uvm_test):
    async def run_phase(self):
        self.raise_objection()
        dut = Scope(cocotb.top, "cdc_")  # the tb_cdc instance of tb_cells
        width = int(dut.par_w.value)
        rng = random.Random(f"{cocotb.RANDOM_SEED}:cdc")
        errors = []
        dut.src_valid.value = 0
        dut.src_rst.value = 1
        dut.dst_rst.value = 1
        for src_p, dst_p, delay in RATIOS:
            sent, got = [], []
            src_clk = Clock(dut.src_clk, src_p, unit="ns")
            dst_clk = Clock(dut.dst_clk, dst_p, unit="ns")
            src_clk.start(start_high=False)
            if delay:
                await Timer(delay, unit="ns")
            dst_clk.start(start_high=False)
            dut.src_rst.value = 1
            dut.dst_rst.value = 1
            for _ in range(6):
                await FallingEdge(dut.src_clk)
            await FallingEdge(dut.dst_clk)
            dut.dst_rst.value = 0
            await FallingEdge(dut.src_clk)
            dut.src_rst.value = 0
            mon = cocotb.start_soon(self.monitor(dut, got, errors))
            count = 150
            src_cycles = 0
            valid = 0
            while len(sent) < count:
                await FallingEdge(dut.src_clk)
                src_cycles += 1
                if not valid and rng.random() < 0.6:
                    data = rng.getrandbits(width)
                    dut.src_data.value = data
                    dut.src_valid.value = 1
                    valid = 1
                await ReadOnly()
                if valid and int(dut.src_ready.value):
                    sent.append(data)
                    valid = 0
                    await FallingEdge(dut.src_clk)
                    src_cycles += 1
                    dut.src_valid.value = 0
                    dut.src_data.value = rng.getrandbits(width)
            # Let the last transfer arrive (watchdog: 40 destination cycles).
            for _ in range(40):
                await FallingEdge(dut.dst_clk)
            mon.cancel()
            if got != sent:
                first = next((i for i, (a, b) in enumerate(zip(got, sent)) if a != b),
                             min(len(got), len(sent)))
                errors.append(f"src {src_p} ns, dst {dst_p} ns, phase {delay} ns: {len(sent)} "
                              f"sent, {len(got)} delivered, first difference at {first}")
            self.logger.info(f"FIGURE cdc src {src_p} ns dst {dst_p} ns phase {delay} ns: "
                             f"{len(got)} of {len(sent)} delivered in order, "
                             f"{src_cycles / max(1, len(sent)):.1f} source cycles per transfer")
            src_clk.stop()
            dst_clk.stop()
            await Timer(50, unit="ns")
        self.errors = errors
        self.drop_objection()

    async def monitor(self, dut, got, errors):
        prev = 0
        while True:
            await FallingEdge(dut.dst_clk)
            await ReadOnly()
            v = int(dut.dst_valid.value)
            if v and prev:
                errors.append("dst_valid high for two destination cycles in a row")
            if v:
                got.append(int(dut.dst_data.value))
            prev = v

    def check_phase(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
