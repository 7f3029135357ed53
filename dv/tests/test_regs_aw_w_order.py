"""Write address and write data in either order (AXI4-Lite: the two channels are independent,
and the register block's chapter says that AW and W may arrive in either order or together):
writes whose AW leads W, or W leads AW, by 1 to 20 reg_clk cycles each take effect and answer
OKAY; a read issued while a write waits for its second half completes meanwhile with its
register's value; a write with W first to an unmapped address answers SLVERR and changes
nothing; a byte store with W first (AWADDR bits 1:0 set, one strobe) writes that byte only."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, with_timeout
from cocotbext.axi import AxiProt
from cocotbext.axi.axil_master import AxiLiteWriteRespCmd

from env.base_test import ErsBaseTest
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import RegCheckError
from env.regmap import R

BOUND_NS = 20_000  # far above any register access


async def start_split_write(master, clk, addr, wdata, wstrb, first, gap):
    """Starts one AXI4-Lite write whose channel `first` ("aw" or "w") is sent `gap` reg_clk
    cycles before the other; returns (the event set with the response, the task that sends the
    second channel). The master is idle before; the caller waits for the event."""
    wr = master.write_if
    event = Event()
    wr.in_flight_operations += 1
    wr._idle.clear()
    await wr.int_write_resp_command_queue.put(
        AxiLiteWriteRespCmd(addr, 4, 1, AxiProt.NONSECURE, event))
    aw = wr.aw_channel._transaction_obj()
    aw.awaddr = addr
    aw.awprot = AxiProt.NONSECURE
    w = wr.w_channel._transaction_obj()
    w.wdata = wdata
    w.wstrb = wstrb
    chans = [(wr.aw_channel, aw), (wr.w_channel, w)]
    if first == "w":
        chans.reverse()
    await chans[0][0].send(chans[0][1])

    async def second():
        await ClockCycles(clk, gap)
        await chans[1][0].send(chans[1][1])

    return event, cocotb.start_soon(second())


async def split_write(master, clk, addr, wdata, wstrb, first, gap):
    event, task = await start_split_write(master, clk, addr, wdata, wstrb, first, gap)
    await task
    await with_timeout(event.wait(), BOUND_NS, "ns")
    return int(event.data.resp)


@pyuvm.test()
class RegsAwWOrderTest(ErsBaseTest):
    budget_cycles = 200_000

    async def body(self):
        env = self.env
        regs = env.regs
        master = regs.master
        clk = env.dut.reg_clk
        scratch = R["ERS_R_SCRATCH"]
        errs = []

        # AW before W and W before AW, by several gaps.
        for n, (first, gap) in enumerate((("aw", 1), ("aw", 4), ("aw", 20), ("w", 1),
                                          ("w", 4), ("w", 20))):
            value = 0x5A000000 | (n << 8) | gap
            resp = await split_write(master, clk, scratch, value, 0xF, first, gap)
            got = await regs.rd(scratch)
            if resp != OKAY or got != value:
                errs.append(f"{first.upper()} first by {gap} cycles: response {resp}, SCRATCH "
                            f"0x{got:08x}, expected OKAY and 0x{value:08x}")

        # A read while a write waits for its other half: the read is answered meanwhile.
        for first in ("aw", "w"):
            value = 0x0BAD0000 if first == "aw" else 0x0BAD0001
            event, task = await start_split_write(master, clk, scratch, value, 0xF, first, 400)
            ident, rresp = await with_timeout(regs.read(R["ERS_R_ID"]), BOUND_NS, "ns")
            if task.done():
                errs.append(f"{first.upper()} first: the read completed only after the write's "
                            f"other half was sent")
            if rresp != OKAY or ident != R["ERS_ID_VALUE"]:
                errs.append(f"read of ID while a write waits for its "
                            f"{'W' if first == 'aw' else 'AW'}: response {rresp}, "
                            f"0x{ident:08x}")
            await task
            await with_timeout(event.wait(), BOUND_NS, "ns")
            got = await regs.rd(scratch)
            if int(event.data.resp) != OKAY or got != value:
                errs.append(f"write with {first.upper()} first around a read: response "
                            f"{int(event.data.resp)}, SCRATCH 0x{got:08x}, expected OKAY and "
                            f"0x{value:08x}")

        # Unmapped address, W first: SLVERR, nothing written.
        await regs.wr(scratch, 0x13572468)
        resp = await split_write(master, clk, 0x4000, 0xFFFFFFFF, 0xF, "w", 3)
        got = await regs.rd(scratch)
        if resp != SLVERR or got != 0x13572468:
            errs.append(f"W-first write to unmapped 0x4000: response {resp} (expected SLVERR), "
                        f"SCRATCH 0x{got:08x}")

        # Byte store, W first: AWADDR bits 1:0 select nothing, the strobe selects byte 2.
        resp = await split_write(master, clk, scratch + 2, 0x00C30000, 0x4, "w", 2)
        got = await regs.rd(scratch)
        if resp != OKAY or got != 0x13C32468:
            errs.append(f"W-first byte store to 0x{scratch + 2:04x}, WSTRB 0100: response "
                        f"{resp}, SCRATCH 0x{got:08x}, expected OKAY and 0x13c32468")
        await regs.wr(scratch, 0)
        if errs:
            raise RegCheckError("; ".join(errs))
