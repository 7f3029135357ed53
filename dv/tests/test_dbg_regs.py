"""Monitor registers and debug window, register level: reset value and access type of every
monitor register (RO ignores writes, RW writable bits only, WO reads zero; TIMESTAMP counts);
every counter snapshot slot (0x3400 + 8i, both halves, i < 112) reads zero after reset, and
after a snapshot the listed indices hold values and the unlisted ones still read zero; the
snapshot area ignores writes (answered OKAY); MON_SNAP_COUNT counts snapshots; SLVERR, with no
effect, on the monitor range's unlisted offsets, on writes into the debug window, on the window
past the halt snapshot and (boot) on trace entries past TRACE_DEPTH; the trace, injection and
halt controls are left at their reset values."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import require_units
from env.dbg_access import fast_registers, normal_clocks
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import Collect, RegCheckError, check_access, check_reset, check_slverr
from env.regmap import M, cnt_addr, cnt_index, monitor_regs, monitor_unmapped, trace_addr


@pyuvm.test()
class DbgRegsTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units("regs", "dbg")
        env = self.env
        regs = env.regs
        await fast_registers(env)
        col = Collect()
        specs = monitor_regs(env.params)
        for spec in specs:
            if spec.name == "TIMESTAMP":
                continue
            await col.run(check_reset(regs, spec))
        a = await regs.rd(M["R_TIMESTAMP"])
        await env.clk.core_cycles(100)
        b = await regs.rd(M["R_TIMESTAMP"])
        if not 100 <= (b - a) % (1 << 32) <= 200:
            col.errs.append(f"TIMESTAMP {a} then {b} 100 cycles later")
        for spec in specs:
            await col.run(check_access(regs, spec, env.rng))
        listed = set(cnt_index(env.params).values())
        for i in range(M["N_CNT_SLOTS"]):
            for high in (False, True):
                v, resp = await regs.read(cnt_addr(i, high))
                if resp != OKAY or v:
                    col.errs.append(f"counter slot {i}{' high' if high else ''} after reset: "
                                    f"0x{v:x} response {resp}")
        await regs.wr(M["R_MON_CTRL"], 1)
        if await regs.rd(M["R_MON_SNAP_COUNT"]) != 1:
            col.errs.append("MON_SNAP_COUNT is not 1 after one snapshot")
        if not await regs.rd(cnt_addr(cnt_index(env.params)["CYCLES"])):
            col.errs.append("CYCLES snapshot zero after a period of cycles")
        for i in range(M["N_CNT_SLOTS"]):
            if i in listed:
                continue
            for high in (False, True):
                v = await regs.rd(cnt_addr(i, high))
                if v:
                    col.errs.append(f"unlisted counter slot {i} reads 0x{v:x}")
        before = await regs.rd(cnt_addr(0))
        resp = await regs.write(cnt_addr(0), 0x12345678)
        if resp != OKAY or await regs.rd(cnt_addr(0)) != before:
            col.errs.append("a write to the snapshot area changed it or was not answered OKAY")
        for addr in monitor_unmapped():
            await col.run(check_slverr(regs, addr, "unlisted monitor / window"))
        for addr in (trace_addr(0), trace_addr(1, 3), M["W_SYND"], M["W_OMEGA"] + 4):
            resp = await regs.write(addr, 0xFFFFFFFF)
            if resp != SLVERR:
                col.errs.append(f"write to the debug window 0x{addr:04x} answered {resp}")
        depth = env.params["TRACE_DEPTH"]
        if trace_addr(depth) < M["W_SYND"]:
            await col.run(check_slverr(regs, trace_addr(depth), "trace entry past the depth"))
        for name in ("TRC_CTRL", "INJ_CTRL", "HALT_CTRL", "TRC_POST"):
            spec = next(s for s in specs if s.name == name)
            if await regs.rd(spec.addr) != spec.reset:
                col.errs.append(f"{name} not back at its reset value")
        if col.errs:
            raise RegCheckError(f"{len(col.errs)} monitor register checks failed: "
                                + "; ".join(col.errs[:20]))
        await normal_clocks(env)
