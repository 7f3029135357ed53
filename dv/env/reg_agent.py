"""Register agent: cocotbext-axi AxiLiteMaster on reg_clk driving s_axil_*, with 32-bit register
reads and writes that return the AXI4-Lite response, helpers that require OKAY, partial-strobe
writes and pipelined (back-to-back) batches of accesses."""

import logging

import cocotb
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)


class RegAccessError(AssertionError):
    pass


class RegAgent:
    def __init__(self, dut, log):
        self.log = log
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.reg_clk,
                                    dut.reg_rst_n, reset_active_level=False)
        for name in ("cocotb.s_axil", f"cocotb.{dut._name}.s_axil"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.accesses = 0

    async def read(self, addr):
        resp = await self.master.read(addr, 4)
        self.accesses += 1
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def write(self, addr, value, strb=0xF):
        """Write the bytes of value selected by a contiguous strobe mask."""
        if strb == 0xF:
            data = (value & 0xFFFFFFFF).to_bytes(4, "little")
            resp = await self.master.write(addr, data)
        else:
            lanes = [i for i in range(4) if strb >> i & 1]
            if not lanes or lanes != list(range(lanes[0], lanes[-1] + 1)):
                raise ValueError("strobe must be contiguous and non-zero")
            data = (value & 0xFFFFFFFF).to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
            resp = await self.master.write(addr + lanes[0], data)
        self.accesses += 1
        return int(resp.resp)

    async def rd(self, addr):
        value, resp = await self.read(addr)
        if resp != OKAY:
            raise RegAccessError(f"read 0x{addr:04x}: response {resp}, expected OKAY")
        return value

    async def wr(self, addr, value):
        resp = await self.write(addr, value)
        if resp != OKAY:
            raise RegAccessError(f"write 0x{addr:04x} = 0x{value:08x}: response {resp}, "
                                 f"expected OKAY")

    async def batch(self, ops):
        """Issue every access of ops at once (the master pipelines them; reads and writes run
        on their own channels) and return [(value or None, resp)] in the order of ops.
        ops: ("r", addr) or ("w", addr, value)."""
        tasks = []
        for op in ops:
            if op[0] == "r":
                tasks.append(cocotb.start_soon(self.master.read(op[1], 4)))
            else:
                data = (op[2] & 0xFFFFFFFF).to_bytes(4, "little")
                tasks.append(cocotb.start_soon(self.master.write(op[1], data)))
        out = []
        for op, task in zip(ops, tasks):
            res = await task
            self.accesses += 1
            if op[0] == "r":
                out.append((int.from_bytes(res.data, "little"), int(res.resp)))
            else:
                out.append((None, int(res.resp)))
        return out
