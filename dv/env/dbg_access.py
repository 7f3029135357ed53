"""Software access to the debug and performance monitor through the register agent, with the
offsets of the register map chapter (dv/env/regmap.py): snapshot-and-clear and counter reads,
trace control, status and entry readout through the debug window, the free-running timestamp
(turned into an offset between trace timestamps and the AXI monitor's core cycles), error
injection, halt arming, status, snapshot readout and resume. Each register write returns the
AXI monitor's core cycles at its issue and at its response: the write took effect between
the two."""

from env.regmap import (M, cnt_addr, cnt_index, is_wide, mbit, rebuild_counter_index,
                        trace_addr, window_addr)
from model.dbg_model import TEV, TraceEntry


class MonitorAccess:
    def __init__(self, env):
        self.env = env
        self.regs = env.regs
        self.params = env.params
        self.idx = cnt_index(env.params)
        self.idx.update(rebuild_counter_index())  # CW_REBUILT, CW_FALLBACK, CW_UNCHECKED
        self.depth = env.params["TRACE_DEPTH"]

    def now(self):
        return self.env.monitor.cycle

    async def wr(self, addr, value):
        c0 = self.now()
        await self.regs.wr(addr, value)
        return c0, self.now()

    async def rd(self, addr):
        return await self.regs.rd(addr)

    # -------------------------------------------------------------- counters
    async def snap(self):
        """Snapshot and clear every counter; returns (issue cycle, response cycle)."""
        return await self.wr(M["R_MON_CTRL"], mbit("MON_SNAP_BIT"))

    async def read_counters(self, names=None):
        names = list(self.idx) if names is None else names
        out = {}
        for n in names:
            i = self.idx[n]
            v = await self.rd(cnt_addr(i))
            if is_wide(n):
                v |= (await self.rd(cnt_addr(i, True))) << 32
            out[n] = v
        return out

    # -------------------------------------------------------------- trace
    async def trace_ctrl(self, enable=True, stop_full=False, trig_unc=False, types=None):
        mask = 0xFE if types is None else sum(1 << t for t in types)
        v = (int(enable) << M["TRC_ENABLE_BIT"] | int(stop_full) << M["TRC_STOP_FULL_BIT"]
             | int(trig_unc) << M["TRC_TRIG_UNC_BIT"] | mask << M["TRC_MASK_LSB"])
        return await self.wr(M["R_TRC_CTRL"], v)

    async def trace_clear(self):
        return await self.wr(M["R_TRC_CLEAR"], mbit("TRC_CLEAR_BIT"))

    async def trace_status(self):
        v = await self.rd(M["R_TRC_STATUS"])
        return {"ptr": v & 0xFFFF, "wrapped": v >> M["TRC_WRAPPED_BIT"] & 1,
                "stopped": v >> M["TRC_STOPPED_BIT"] & 1,
                "triggered": v >> M["TRC_TRIGGERED_BIT"] & 1, "raw": v}

    async def read_entry(self, i):
        words = [await self.rd(trace_addr(i, w)) for w in range(4)]
        return TraceEntry.unpack(words, i)

    async def read_trace(self, status=None):
        """Every entry written since the last clear, oldest first (from the pointer when the
        trace wrapped)."""
        st = status or await self.trace_status()
        if st["wrapped"]:
            order = [(st["ptr"] + i) % self.depth for i in range(self.depth)]
        else:
            order = list(range(st["ptr"]))
        return [await self.read_entry(i) for i in order]

    async def ts_offset(self):
        """(lo, hi): AXI-monitor cycle = trace timestamp + offset, offset in [lo, hi] (the
        TIMESTAMP read sampled the counter between the access's issue and response)."""
        c0 = self.now()
        ts = await self.rd(M["R_TIMESTAMP"])
        c1 = self.now()
        return c0 - ts, c1 - ts

    # -------------------------------------------------------------- injection
    async def inject(self, lanes, beat, sym, tag=None, index=None, every=False, erase=False):
        await self.wr(M["R_INJ_LANES"], lanes)
        await self.wr(M["R_INJ_BEAT"], beat)
        await self.wr(M["R_INJ_SYM"], sym)
        await self.wr(M["R_INJ_TAG"], tag or 0)
        await self.wr(M["R_INJ_INDEX"], index or 0)
        ctrl = (mbit("INJ_ARM_BIT") | int(every) << M["INJ_EVERY_BIT"]
                | int(tag is not None) << M["INJ_BY_TAG_BIT"]
                | int(index is not None) << M["INJ_BY_INDEX_BIT"]
                | int(erase) << M["INJ_ERASE_BIT"])
        return await self.wr(M["R_INJ_CTRL"], ctrl)

    async def inject_off(self):
        return await self.wr(M["R_INJ_CTRL"], 0)

    # -------------------------------------------------------------- halt
    async def halt_arm(self, any_cw=False):
        return await self.wr(M["R_HALT_CTRL"],
                             mbit("HALT_ARM_BIT") | int(any_cw) << M["HALT_ANY_BIT"])

    async def halt_status(self):
        v = await self.rd(M["R_HALT_STATUS"])
        return {"halted": v >> M["HALT_HALTED_BIT"] & 1,
                "snap_valid": v >> M["HALT_SNAP_VALID_BIT"] & 1,
                "snap_match": v >> M["HALT_SNAP_MATCH_BIT"] & 1, "raw": v}

    async def halt_resume(self):
        return await self.wr(M["R_HALT_RESUME"], mbit("HALT_RESUME_BIT"))

    async def halt_snapshot(self):
        t2 = 2 * self.params["T_MAX"]
        snap = {}
        for kind, n in (("SYND", t2), ("TSYN", t2), ("GAMMA", t2 + 1), ("SIGMA", t2 + 1),
                        ("OMEGA", t2)):
            snap[kind] = [await self.rd(window_addr(kind, j)) for j in range(n)]
        ctx = await self.rd(M["R_HALT_CTX"])
        dec = await self.rd(M["R_HALT_DEC"])
        era = await self.rd(M["R_HALT_ERA"])
        snap["ctx"] = {"cw_idx": ctx & 0xFFFF, "slot": ctx >> 16 & 3, "prof": ctx >> 20 & 7,
                       "queue": ctx >> 24 & 7}
        snap["tag"] = await self.rd(M["R_HALT_TAG"]) & 0xFFFF
        snap["dec"] = {"ok": dec & 1, "reason": dec >> 1 & 7, "fail": dec >> 4 & 1,
                       "overflow": dec >> 5 & 1, "n_err": dec >> 8 & 0x3F,
                       "n_era": dec >> 16 & 0x3F, "degree": dec >> 24 & 0x3F}
        snap["era"] = {"count": era & 0x3F, "overflow": era >> 8 & 1}
        return snap


ALL_TYPES = tuple(sorted(TEV.values()))

# The monitor tests that read many registers run the register clock at the core clock's rate
# (a ratio the register block's crossing supports; the register tests cover the others), so
# that a read takes about a dozen core cycles instead of about forty.
FAST_REG = (2000, 2000, 700)  # core_clk period, reg_clk period, reg_clk phase (ps)


async def fast_registers(env):
    """Restart the clocks with FAST_REG and reset the design (call before the bring-up)."""
    await env.clk.start(*FAST_REG)
    await env.clk.reset()


async def normal_clocks(env):
    """Back to the nominal clocks, with a reset (the end of a test that used FAST_REG)."""
    await env.clk.start()
    await env.clk.reset()
