"""The requirements' corner case "a profile rewrite while its jobs are in flight": with a long
decode job on profile 0 in flight (STATE reads LOCKED with a use count), a write to the
profile's K register answers SLVERR, leaves the register unchanged and sets ERR_CAUSE.PROF_LOCKED
and IRQ_STATUS.ERROR; the job, and a second one queued behind it, finish with the old code's
values (checked against the model of the old profile). Once they have completed (use count 0,
not locked) the same rewrite, with its commit, is taken and recomputed: a job on the new code
then completes with the new code's values."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import check_err_cause
from env.regmap import R, p_reg
from env.stimulus import decode_job
from model.top_model import Profile


@pyuvm.test()
class ProfRewriteTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        regs = env.regs
        rng = env.rng
        await self.bring_up()
        old = env.profiles[0]
        new = Profile(old.field, old.n, old.k + 2, old.fcr, old.punct)  # n-k two less
        t = old.t
        jobs = [decode_job(env, 0, 0x160 + i, 0, [rng.randint(0, t) for _ in range(6)])
                for i in range(2)]
        await env.drv.submit(0, jobs)
        state = p_reg(0, R["ERS_P_STATE"])
        for _ in range(200):
            st = await regs.rd(state)
            if st & R["ERS_P_STATE_LOCKED"]:
                break
            await env.clk.core_cycles(8)
        else:
            raise AssertionError("profile 0 never read LOCKED with its job in flight")
        use = (st >> R["ERS_P_STATE_USE_SHIFT"]) & R["ERS_P_STATE_USE_MASK"]
        if use < 1:
            raise AssertionError(f"profile 0 LOCKED with use count {use}")
        resp = await regs.write(p_reg(0, R["ERS_P_K"]), new.k)
        if resp != 2:
            raise AssertionError(f"write to a locked profile answered {resp}, expected SLVERR")
        k = await regs.rd(p_reg(0, R["ERS_P_K"]))
        if k != old.k:
            raise AssertionError(f"refused write changed K to {k}")
        await check_err_cause(env, R["ERS_ERR_PROF_LOCKED"], "after the refused write")
        await env.drv.run_until_done()
        st = await regs.rd(state)
        if st & R["ERS_P_STATE_LOCKED"] or (st >> R["ERS_P_STATE_USE_SHIFT"]) & 0xFF:
            raise AssertionError(f"profile 0 STATE 0x{st:x} after its jobs completed")
        if not await env.drv.set_profile(0, new):
            raise AssertionError("model refuses the new profile")
        env.profiles[0] = new
        job = decode_job(env, 0, 0x168, 0, [rng.randint(0, new.t) for _ in range(2)])
        await env.drv.submit(0, [job])
        await self.finish()
        cause = await regs.rd(R["ERS_R_ERR_CAUSE"])
        if cause:
            raise AssertionError(f"ERR_CAUSE 0x{cause:x} after the accepted rewrite")
