"""ers_ram_par alone (W = 20: three bytes, the last of 4 bits), its store side driven by the
bench: the stored word is {parity, wr_data} with parity bit g the even parity of byte g
(bits 8g+7..8g), inverted for injected writes (byte 0's bit, or every bit with ALL); on the
read side rd_data is the data part of rd_store and rd_perr[g] = 1 exactly when byte g and its
stored bit have odd parity; both combinational. Random words with and without injection
(one-shot, ALL, COUNT = n, COUNT = 0 cancelling, loads for other RAM numbers, a load in the
cycle of a write), every stored word and every read flag computed here from the definition."""

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from pyuvm import uvm_test

from ram_base_test import N_RAM_IDS, PERIOD_NS, RamModel
from unit.lib.cycle_engine import make_rng
from unit.lib.unit_test_base import Scope


def byte_parity(data, w):
    """Bit g: XOR of the bits of byte g of data (bits 8g+7..8g, the last byte partial)."""
    ng = (w + 7) // 8
    out = 0
    for g in range(ng):
        byte = (data >> (8 * g)) & ((1 << min(8, w - 8 * g)) - 1)
        out |= (bin(byte).count("1") & 1) << g
    return out


@pyuvm.test()
class RamParCellTest(uvm_test):
    async def run_phase(self):
        self.raise_objection()
        top = cocotb.top
        dut = Scope(top, "par_")
        clk = Clock(top.clk, PERIOD_NS, unit="ns")
        top.rst.value = 1
        clk.start(start_high=False)
        self.errors = []
        try:
            self.rng = make_rng(cocotb.RANDOM_SEED, "RamParCellTest")
            w = int(dut.par_w.value)
            rid = int(dut.par_id.value)
            self.model = RamModel(w, 1, rid, 1)
            self.dut, self.w, self.rid = dut, w, rid
            dut.inj_load.value = 0
            dut.inj_ram.value = 0
            dut.inj_count.value = 0
            dut.inj_all.value = 0
            dut.wr_en.value = 0
            for _ in range(3):
                await FallingEdge(top.clk)
            self.model.step(rst=True)
            top.rst.value = 0
            full = (1 << self.model.ng) - 1
            # Words without injection, every read flag pattern.
            for _ in range(300):
                await self.cycle(wr=True, want=0)
            plan = [((rid, 1, 0), [1, 0, 0]),
                    ((rid, 1, 1), [full, 0]),
                    ((rid, 4, 0), [1, 1, 1, 1, 0]),
                    ((rid, 3, 1), [full, full, full, 0])]
            for inj, expect in plan:
                await self.cycle(inj=inj)
                for want in expect:
                    await self.cycle(wr=True, want=want)
                    await self.cycle()  # a cycle without a write does not count
            await self.cycle(inj=(rid, 5, 0))
            await self.cycle(wr=True, want=1)
            await self.cycle(inj=(rid, 0, 1))
            await self.cycle(wr=True, want=0)
            for other in range(N_RAM_IDS):
                if other != rid:
                    await self.cycle(inj=(other, 7, 1))
            await self.cycle(wr=True, want=0)
            await self.cycle(inj=(rid, 2, 0))
            await self.cycle(inj=((rid + 3) % N_RAM_IDS, 0, 0))
            for want in (1, 1, 0):
                await self.cycle(wr=True, want=want)
            await self.cycle(wr=True, inj=(rid, 2, 1), want=0)
            for want in (full, full, 0):
                await self.cycle(wr=True, want=want)
            await self.cycle(inj=(rid, 4, 1))
            top.rst.value = 1
            self.model.step(rst=True)
            await FallingEdge(top.clk)
            top.rst.value = 0
            await self.cycle(wr=True, want=0)
            if self.errors:
                raise AssertionError(f"{len(self.errors)} mismatches, first: "
                                     + "; ".join(self.errors[:5]))
        finally:
            clk.stop()
            await Timer(PERIOD_NS, unit="ns")
            self.drop_objection()

    async def cycle(self, wr=False, inj=None, want=None):
        """One cycle; a write (random data) whose inverted bits must be `want`; a random read
        word every cycle."""
        d = self.dut
        w, ng = self.w, self.model.ng
        data = self.rng.getrandbits(w)
        d.wr_en.value = int(wr)
        d.wr_data.value = data
        d.inj_load.value = int(inj is not None)
        if inj is not None:
            d.inj_ram.value, d.inj_count.value, d.inj_all.value = inj
        store = self.rng.getrandbits(w + ng)
        d.rd_store.value = store
        await Timer(1, unit="ns")
        flip = self.model.flip_now() if wr else 0
        if wr and flip != want:
            self.errors.append(f"model inverts 0b{flip:b}, the specification 0b{want:b}")
        exp_store = data | ((byte_parity(data, w) ^ flip) << w)
        got_store = int(d.wr_store.value)
        if wr and got_store != exp_store:
            self.errors.append(f"wr_data 0x{data:x}: wr_store 0x{got_store:x}, expected "
                               f"0x{exp_store:x}")
        rdata = store & ((1 << w) - 1)
        exp_perr = byte_parity(rdata, w) ^ (store >> w)
        got_d, got_p = int(d.rd_data.value), int(d.rd_perr.value)
        if got_d != rdata or got_p != exp_perr:
            self.errors.append(f"rd_store 0x{store:x}: rd_data 0x{got_d:x} rd_perr 0b{got_p:b}, "
                               f"expected 0x{rdata:x} 0b{exp_perr:b}")
        self.model.step(wr=(0, data) if wr else None, inj=inj)
        await FallingEdge(cocotb.top.clk)
        d.wr_en.value = 0
        d.inj_load.value = 0
