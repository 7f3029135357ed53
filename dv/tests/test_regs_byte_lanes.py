"""Byte strobes on every writable register (register map, "Access rules": byte strobes select
the bytes written): each read/write register of the global range, of the first and the last
queue (its rings not enabled, so the ring registers take writes) and the fields of one profile
is written with each single-byte strobe in turn. The register must take exactly the strobed
byte of its fields and keep the others; a value that the owner refuses (a ring size below 2, a
doorbell not below the ring size) answers SLVERR and changes nothing. W1C bits: a write of
ones whose strobe misses the byte of the bits clears none of them; with the byte strobed it
clears them. Q_CTRL and the global CTRL: a write whose strobe misses byte 0 neither enables
nor aborts. The profile written is then restored and committed again."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import require_units
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import RegCheckError, settle_irq
from env.regmap import R, global_regs, p_reg, profile_regs, q_reg, queue_regs
from model.top_model import Profile

LANES = (0x1, 0x2, 0x4, 0x8)


def lane_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


class Lanes:
    def __init__(self, regs, rng):
        self.regs = regs
        self.rng = rng
        self.errs = []

    async def rw(self, name, addr, mask, base, refuse=None):
        """Write `base` in full, then each byte lane of a pattern that differs from base in
        every bit; check the register after each write. refuse(value) -> True when the owner
        refuses the merged value."""
        regs = self.regs
        await regs.wr(addr, base)
        held = base & mask
        for strb in LANES:
            pattern = ~base & 0xFFFFFFFF
            lm = lane_mask(strb)
            merged = ((held & ~lm) | (pattern & lm)) & mask
            refused = bool(refuse and refuse(merged))
            resp = await regs.write(addr, pattern, strb)
            got = await regs.rd(addr)
            want = held if refused else merged
            if resp != (SLVERR if refused else OKAY) or got != want:
                self.errs.append(
                    f"{name} (0x{addr:04x}) holding 0x{held:08x}: wrote 0x{pattern:08x} with "
                    f"WSTRB {strb:04b}: response {resp}, reads 0x{got:08x}; expected "
                    f"{'SLVERR' if refused else 'OKAY'} and 0x{want:08x}")
                await regs.wr(addr, want)  # go on from the expected state
            held = want

    def fail_if_any(self):
        if self.errs:
            shown = self.errs[:10] + ([f"... {len(self.errs) - 10} more"]
                                      if len(self.errs) > 10 else [])
            raise RegCheckError("byte strobes:\n  " + "\n  ".join(shown))


@pyuvm.test()
class RegsByteLanesTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units("regs", "qm", "prof")
        env = self.env
        regs = env.regs
        drv = env.drv
        nq = env.params["N_QUEUES"]
        chk = Lanes(regs, env.rng)
        for p in env.profiles:
            await drv.wait_profile_valid(p)

        # Global read/write registers (CTRL and the enables: one bit field in byte 0).
        for spec in global_regs(env.params):
            if spec.access == "RW":
                await chk.rw(spec.name, spec.addr, spec.mask, 0x5AC3A53C & spec.mask)
                await regs.wr(spec.addr, spec.reset)

        # Queue registers of the first and the last queue, rings not enabled.
        for q in sorted({0, nq - 1}):
            specs = {s.name[len(f"Q{q}_"):]: s for s in queue_regs(q)}
            for name in ("SQ_BASE_LO", "SQ_BASE_HI", "CQ_BASE_LO", "CQ_BASE_HI", "WEIGHT",
                         "ADDR_EXT", "COAL"):
                s = specs[name]
                await chk.rw(s.name, s.addr, s.mask, 0xC33C5AA5 & s.mask)
            for size, db in (("SQ_SIZE", "SQ_TAIL"), ("CQ_SIZE", "CQ_HEAD")):
                s = specs[size]
                # Sizes (a merged value below 2 would be refused): 0x0102, then 0x01FD, 0xFEFD.
                await chk.rw(s.name, s.addr, s.mask, 0x0102, refuse=s.refuse)
                ring = await regs.rd(s.addr)
                d = specs[db]
                # Doorbell of that ring (0xFEFD entries): lane 1 of ~1 gives 0xFEFE, refused.
                await chk.rw(d.name, d.addr, d.mask, 0x0001 if ring > 1 else 0,
                             refuse=lambda v, n=ring: n > 1 and v >= n)
                await regs.wr(s.addr, 16)  # leave a ring of 16, pointers cleared
            # Q_CTRL: bits 0 (enable) and 1 (abort) are in byte 0. A write of ones under any
            # other lane changes nothing; under lane 0 with only the enable it enables.
            ctrl = specs["CTRL"].addr
            for strb in LANES[1:]:
                resp = await regs.write(ctrl, 0xFFFFFFFF, strb)
                got = await regs.rd(ctrl)
                st = await regs.rd(specs["STATUS"].addr)
                if resp != OKAY or got != 0 or st & R["ERS_QSTATUS_ABORT_DONE"]:
                    chk.errs.append(f"Q{q}_CTRL: ones with WSTRB {strb:04b}: response {resp}, "
                                    f"CTRL 0x{got:x}, STATUS 0x{st:x}; expected OKAY, 0, no "
                                    f"abort")
            resp = await regs.write(ctrl, R["ERS_QCTRL_ENABLE"], 0x1)
            got = await regs.rd(ctrl)
            if resp != OKAY or got != R["ERS_QCTRL_ENABLE"]:
                chk.errs.append(f"Q{q}_CTRL: enable with WSTRB 0001: response {resp}, CTRL "
                                f"0x{got:x}")
            resp = await regs.write(ctrl, 0x100, 0x3)
            got = await regs.rd(ctrl)
            if resp != OKAY or got != 0:
                chk.errs.append(f"Q{q}_CTRL: 0x100 with WSTRB 0011: response {resp}, CTRL "
                                f"0x{got:x}, expected disabled")
            for name in ("SQ_BASE_LO", "SQ_BASE_HI", "CQ_BASE_LO", "CQ_BASE_HI", "ADDR_EXT",
                         "COAL"):
                await regs.wr(specs[name].addr, 0)
            await regs.wr(specs["WEIGHT"].addr, 1)

        # W1C: ERR_CAUSE.PROF_BAD and IRQ_STATUS.ERROR from a bad commit of the last
        # profile; ones under lanes 1..3 clear nothing, under lane 0 they clear.
        p = env.params["N_PROFILES"] - 1
        await drv.set_profile(p, Profile(0, 10, 20), wait=False)
        await settle_irq(env.dut)
        bad, err = R["ERS_ERR_PROF_BAD"], R["ERS_IRQ_ERROR"]
        for reg, bit in (("ERS_R_ERR_CAUSE", bad), ("ERS_R_IRQ_STATUS", err)):
            for strb in LANES[1:] + LANES[:1]:
                before = await regs.rd(R[reg])
                resp = await regs.write(R[reg], 0xFFFFFFFF, strb)
                got = await regs.rd(R[reg])
                want = before & ~bit if strb == 0x1 else before
                if not before & bit or resp != OKAY or got != want:
                    chk.errs.append(f"{reg[6:]} 0x{before:x}: ones with WSTRB {strb:04b}: "
                                    f"response {resp}, reads 0x{got:x}, expected 0x{want:x}")

        # Profile fields: each lane of the last profile's registers (not in use: no job).
        for spec in profile_regs(p, None):
            if spec.access == "RW":
                await chk.rw(spec.name, spec.addr, spec.mask, 0x0155 & spec.mask)
        shipped = env.profiles.get(p)
        if shipped:
            await drv.set_profile(p, shipped)
        else:
            for spec in profile_regs(p, None):
                if spec.access == "RW":
                    await regs.wr(spec.addr, 0)
        # The bad commit and possibly the restore of a non-shipped profile raised causes.
        await regs.wr(R["ERS_R_ERR_CAUSE"], 0xFFFFFFFF)
        await regs.wr(R["ERS_R_IRQ_STATUS"], 0xFFFFFFFF)
        chk.fail_if_any()
        state = await regs.rd(p_reg(p, R["ERS_P_STATE"]))
        want = R["ERS_PS_VALID"] if shipped else R["ERS_PS_INVALID"]
        if state & R["ERS_P_STATE_MASK"] != want:
            raise RegCheckError(f"profile {p} after the restore: STATE 0x{state:08x}")
        for q in sorted({0, nq - 1}):
            size = await regs.rd(q_reg(q, R["ERS_Q_SQ_SIZE"]))
            if size != 16:
                raise RegCheckError(f"Q{q}_SQ_SIZE = {size} at the end, expected 16")
