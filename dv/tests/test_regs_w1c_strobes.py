"""Byte strobes on the W1C status registers: byte strobes select the bytes written, so a write
of all ones whose WSTRB leaves out byte 0 clears none of the status bits held in byte 0
(ERR_CAUSE, IRQ_STATUS), and the same write with byte 0 strobed clears them. The writes carry
ones on every byte lane, the lanes not strobed included, as a processor's narrow store that
replicates its data across the bus (AXI: the data of a lane not strobed is not written). The
status is raised by a real event, a profile commit with invalid fields (k > n), and the profile
is then restored."""

import pyuvm
from cocotb.triggers import Event
from cocotbext.axi import AxiProt
from cocotbext.axi.axil_master import AxiLiteWriteRespCmd

from env.base_test import ErsBaseTest
from env.config import require_units
from env.reg_agent import OKAY
from env.reg_checks import RegCheckError, settle_irq
from env.regmap import R
from model.top_model import Profile


async def write_lanes(master, addr, wdata, wstrb):
    """One AXI4-Lite write with WDATA and WSTRB exactly as given (the master's own write path
    zeroes the lanes not strobed); returns BRESP. The master is idle before and after."""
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
    await wr.aw_channel.send(aw)
    await wr.w_channel.send(w)
    await event.wait()
    return int(event.data.resp)


@pyuvm.test()
class RegsW1cStrobeTest(ErsBaseTest):
    budget_cycles = 300_000

    async def body(self):
        require_units("regs", "prof")
        env = self.env
        regs = env.regs
        drv = env.drv
        dut = env.dut
        for p in env.profiles:
            await drv.wait_profile_valid(p)
        p = 2 if env.params["N_PROFILES"] > 2 else 1
        bad = R["ERS_ERR_PROF_BAD"]
        err = R["ERS_IRQ_ERROR"]
        errs = []

        async def expect(reg, want, what):
            got = await regs.rd(R[reg])
            if got != want:
                errs.append(f"{what}: {reg[6:]} = 0x{got:08x}, expected 0x{want:08x}")

        await drv.set_profile(p, Profile(0, 10, 20), wait=False)
        await settle_irq(dut)
        await expect("ERS_R_ERR_CAUSE", bad, "bad profile commit")
        await expect("ERS_R_IRQ_STATUS", err, "bad profile commit")
        for reg in ("ERS_R_ERR_CAUSE", "ERS_R_IRQ_STATUS"):
            for strb in (0xE, 0x2, 0x4, 0x8, 0xC, 0x6, 0x0):
                resp = await write_lanes(regs.master, R[reg], 0xFFFFFFFF, strb)
                if resp != OKAY:
                    errs.append(f"write of ones to {reg[6:]} with WSTRB {strb:04b}: response "
                                f"{resp}, expected OKAY")
            await expect("ERS_R_ERR_CAUSE", bad, f"after writes of ones to {reg[6:]} without "
                         f"byte 0")
            await expect("ERS_R_IRQ_STATUS", err, f"after writes of ones to {reg[6:]} without "
                         f"byte 0")
        await write_lanes(regs.master, R["ERS_R_IRQ_STATUS"], 0xFFFFFFFF, 0x1)
        await expect("ERS_R_IRQ_STATUS", 0, "after a write of ones with WSTRB 0001")
        await expect("ERS_R_ERR_CAUSE", bad, "cause stays until cleared itself")
        await write_lanes(regs.master, R["ERS_R_ERR_CAUSE"], 0xFFFFFFFF, 0x1)
        await expect("ERS_R_ERR_CAUSE", 0, "after a write of ones with WSTRB 0001")
        shipped = env.profiles.get(p)
        if shipped:
            await drv.set_profile(p, shipped)
        else:
            await drv.set_profile(p, Profile(0, 0, 0), wait=False)
            # Zero fields are invalid too: the cause is raised again, then cleared.
            await settle_irq(dut)
            await regs.wr(R["ERS_R_ERR_CAUSE"], bad)
            await regs.wr(R["ERS_R_IRQ_STATUS"], err)
        await expect("ERS_R_ERR_CAUSE", 0, "at the end")
        await expect("ERS_R_IRQ_STATUS", 0, "at the end")
        if errs:
            raise RegCheckError("; ".join(errs))
