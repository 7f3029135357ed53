"""Base test of the RAM wrapper bench (tb_ram): a cycle driver of one wrapper instance and a
Python model of the wrapper as its header and the architecture chapter ("RAM parity") specify
it. Model: a word written is read back unchanged one cycle after the read; rd_data and rd_perr
hold the word of the last read until the next read (also through writes of the single-port
wrapper); one even-parity bit per byte (bits 8g+7..8g, the last byte partial) is stored, so
rd_perr[g] is 1 exactly when the stored bit of byte g was inverted by an injection. Injection:
a load for the wrapper's RAM number sets the count of writes to invert (0 cancels) and ALL
(every byte's bit, else byte 0's); each write while the count is not zero is inverted and
counts down; a load in the cycle of a write takes effect from the next write; a load for
another RAM number changes nothing; the reset clears the injection state and nothing else.
Words are never read in the cycle they are written (the wrapper leaves that undefined), and
never before they are written."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from pyuvm import uvm_test

from unit.lib.cycle_engine import make_rng
from unit.lib.unit_test_base import Scope

PERIOD_NS = 10
# Wrapper instances of tb_ram: (scope, kind) with kind "1r1w" or "1p".
RAM_SCOPES = [("r2f", "1r1w"), ("r2m", "1r1w"), ("r2s", "1r1w"), ("p1f", "1p"),
              ("p1m", "1p")]
N_RAM_IDS = 16  # values of the injection's 4-bit RAM field


class RamCheckError(AssertionError):
    pass


class RamModel:
    """The wrapper as specified (see the module docstring)."""

    def __init__(self, w, depth, par_id, parity):
        self.w, self.depth, self.par_id, self.parity = w, depth, par_id, parity
        self.ng = (w + 7) // 8
        self.mem = {}  # address -> (data, parity bits inverted when it was written)
        self.cnt = 0  # injected writes still to come
        self.all = 0
        self.last = None  # (address, data, perr) of the last read

    def flip_now(self):
        """Parity bits a write in this cycle inverts."""
        if not self.parity or self.cnt == 0:
            return 0
        return (1 << self.ng) - 1 if self.all else 1

    def step(self, wr=None, rd=None, inj=None, rst=False):
        """One clock edge: wr (address, data), rd address, inj (ram, count, all)."""
        flip = self.flip_now() if wr is not None else 0
        if rd is not None:
            data, f = self.mem[rd]
            self.last = (rd, data, f)
        if wr is not None:
            self.mem[wr[0]] = (wr[1] & ((1 << self.w) - 1), flip)
        if rst:
            self.cnt, self.all = 0, 0
        elif inj is not None and inj[0] == self.par_id:
            self.cnt, self.all = inj[1], inj[2]
        elif wr is not None and self.cnt:
            self.cnt -= 1
        return flip


class RamDriver:
    """Drives one wrapper instance a cycle at a time and checks rd_data and rd_perr against
    the model after every clock edge. Inputs change at the falling edge."""

    def __init__(self, dut, kind, log):
        self.dut, self.kind, self.log = dut, kind, log
        self.w = int(dut.par_w.value)
        self.depth = int(dut.par_depth.value)
        self.par_id = int(dut.par_id.value)
        self.parity = int(dut.par_parity.value)
        self.model = RamModel(self.w, self.depth, self.par_id, self.parity)
        self.errors = []
        self.checked = 0
        self.failing_reads = 0
        self._idle()

    def _idle(self):
        d = self.dut
        d.inj_load.value = 0
        d.inj_ram.value = 0
        d.inj_count.value = 0
        d.inj_all.value = 0
        if self.kind == "1r1w":
            d.wr_en.value = 0
            d.rd_en.value = 0
        else:
            d.en.value = 0
            d.we.value = 0

    async def cycle(self, wr=None, rd=None, inj=None, rst=False):
        """One cycle: drive, let the clock edge pass, check. Returns the parity bits the model
        inverts for the write of this cycle."""
        d = self.dut
        if self.kind == "1p" and wr is not None and rd is not None:
            raise ValueError("single-port: one access per cycle")
        if wr is not None and rd is not None and wr[0] == rd:
            raise ValueError("a word is not read in the cycle it is written")
        self._idle()
        cocotb.top.rst.value = 1 if rst else 0
        if inj is not None:
            d.inj_load.value = 1
            d.inj_ram.value = inj[0]
            d.inj_count.value = inj[1]
            d.inj_all.value = inj[2]
        if self.kind == "1r1w":
            if wr is not None:
                d.wr_en.value = 1
                d.wr_addr.value = wr[0]
                d.wr_data.value = wr[1]
            if rd is not None:
                d.rd_en.value = 1
                d.rd_addr.value = rd
        else:
            if wr is not None:
                d.en.value = 1
                d.we.value = 1
                d.addr.value = wr[0]
                d.wr_data.value = wr[1]
            elif rd is not None:
                d.en.value = 1
                d.we.value = 0
                d.addr.value = rd
        flip = self.model.step(wr, rd, inj, rst)
        await FallingEdge(cocotb.top.clk)
        self.check(fresh=rd is not None)
        return flip

    def check(self, fresh):
        last = self.model.last
        if last is None:
            return  # nothing read yet: rd_data undefined
        addr, data, perr = last
        got_d = int(self.dut.rd_data.value)
        got_p = int(self.dut.rd_perr.value)
        self.checked += 1
        if fresh and perr:
            self.failing_reads += 1
        if got_d != data or got_p != perr:
            how = "read now" if fresh else "held"
            self.errors.append(f"cycle {self.checked}: word {addr} ({how}): rd_data 0x{got_d:x} "
                               f"rd_perr 0b{got_p:b}, expected 0x{data:x} 0b{perr:b}")

    async def reset(self, cycles=2):
        for _ in range(cycles):
            await self.cycle(rst=True)

    def raise_errors(self, what):
        if self.errors:
            raise RamCheckError(f"{what}: {len(self.errors)} mismatches, first: "
                                + "; ".join(self.errors[:5]))


class RamBaseTest(uvm_test):
    scope = ""
    kind = "1r1w"

    async def run_phase(self):
        self.raise_objection()
        cocotb.top.rst.value = 1
        clk = Clock(cocotb.top.clk, PERIOD_NS, unit="ns")
        clk.start(start_high=False)
        try:
            await FallingEdge(cocotb.top.clk)
            self.rng = make_rng(cocotb.RANDOM_SEED, type(self).__name__)
            self.drv = RamDriver(Scope(cocotb.top, self.scope + "_"), self.kind, self.logger)
            await self.drv.reset()
            await self.body()
            self.drv.raise_errors(type(self).__name__)
            self.logger.info(f"{self.scope}: {self.drv.checked} cycles checked, "
                             f"{self.drv.failing_reads} reads of failing words")
        finally:
            clk.stop()
            await Timer(PERIOD_NS, unit="ns")
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    # -------------------------------------------------------------- stimulus helpers
    def rand_data(self):
        return self.rng.getrandbits(self.drv.w)

    def rand_addr(self, exclude=None):
        while True:
            a = self.rng.randrange(self.drv.depth)
            if a != exclude:
                return a

    async def write_all(self):
        """Write every word once (each read later is then of a written word)."""
        for a in range(self.drv.depth):
            await self.drv.cycle(wr=(a, self.rand_data()))

    async def random_traffic(self, cycles, p_wr=0.5, p_rd=0.5):
        """Random writes and reads of written words; returns the writes (address order)."""
        drv = self.drv
        writes = []
        for _ in range(cycles):
            wr = rd = None
            written = list(drv.model.mem)
            if self.rng.random() < p_wr:
                wr = (self.rand_addr(), self.rand_data())
            if written and self.rng.random() < p_rd and (self.kind == "1r1w" or wr is None):
                rd = self.rng.choice(written)
                if wr is not None and rd == wr[0]:
                    rd = None
            await drv.cycle(wr=wr, rd=rd)
            if wr is not None:
                writes.append(wr[0])
        return writes
