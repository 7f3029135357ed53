"""Profile registers (profile unit range, 0x20 per profile): after reset the shipped profiles
(enterprise 0 = RS(255,239) GF(2^8), 1 = RS(528,514) GF(2^10); boot RS(255,247), RS(528,520))
read their values and reach STATE VALID after the post-reset computation (COMPUTING on the way,
never locked, use count 0); the other profiles read zero and INVALID. STATE is read-only,
COMMIT reads zero; field registers keep their writable bits (on an invalid profile; in boot, on
profile 1, restored and recommitted to VALID)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import require_units
from env.reg_checks import Collect, check_access, check_reset, check_slverr
from env.regmap import R, p_reg, profile_regs


@pyuvm.test()
class RegsProfileTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units("regs", "prof")
        env = self.env
        regs = env.regs
        drv = env.drv
        npf = env.params["N_PROFILES"]
        col = Collect()
        for p in range(npf):
            shipped = env.profiles.get(p)
            if shipped:
                waited = await drv.wait_profile_valid(p)
                env.logger.info(f"profile {p} VALID after about {waited} core cycles of polling")
            for spec in profile_regs(p, shipped):
                await col.run(check_reset(regs, spec))
        for p in range(npf):
            shipped = env.profiles.get(p)
            specs = profile_regs(p, shipped)
            for spec in specs:
                if spec.access in ("RO", "WO"):
                    await col.run(check_access(regs, spec, env.rng))
            if not shipped:
                for spec in specs:
                    if spec.access == "RW":
                        await col.run(check_access(regs, spec, env.rng))
                await col.run(check_reset(regs, specs[-1]))  # still INVALID, nothing committed
        if len(env.profiles) == npf:
            # Every profile is shipped (boot): exercise profile 1's fields, then restore it.
            p = npf - 1
            for spec in profile_regs(p, env.profiles[p]):
                if spec.access == "RW":
                    await col.run(check_access(regs, spec, env.rng))
            await drv.set_profile(p, env.profiles[p])
            for spec in profile_regs(p, env.profiles[p]):
                await col.run(check_reset(regs, spec))
        await col.run(check_slverr(regs, p_reg(0, 0x1C)))
        if npf < 128:
            await col.run(check_slverr(regs, p_reg(npf, 0)))
        state = await regs.rd(p_reg(0, R["ERS_P_STATE"]))
        if state & R["ERS_P_STATE_LOCKED"]:
            col.errs.append("profile 0 locked with no job in flight")
        col.done()
