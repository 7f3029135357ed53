"""A job dispatched to a profile that is computing waits without blocking the dispatch of other
queues (the queue manager's dispatch and the architecture's job flow): profile 1 is committed
again (STATE COMPUTING for a few hundred cycles) and right after the commit queue 0 gets a
decode job on profile 1 and then the last queue a decode job on profile 0. The second job's
data reads start before the first job's, and before profile 1 is VALID again; both complete
with correct data."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.err_tools import RS_COPY
from env.regmap import R, p_reg, q_reg
from env.stimulus import decode_job
from model.top_model import Profile


@pyuvm.test()
class ProfWaitTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        regs = env.regs
        drv = env.drv
        rng = env.rng
        nq = env.params["N_QUEUES"]
        q1 = nq - 1
        await self.bring_up(queues=(0, q1))
        old = env.profiles[1]
        tmax = env.params["T_MAX"]
        new = Profile(old.field, old.n, old.n - 2 * tmax, old.fcr, old.punct)
        env.profiles[1] = new
        a = decode_job(env, 0, 0x170, 1, [rng.randint(0, new.t)])
        b = decode_job(env, q1, 0x270, 0, [rng.randint(0, env.profiles[0].t)])
        # Descriptors in the rings first, so that the doorbells follow the commit closely.
        for q, job in ((0, a), (q1, b)):
            qm = drv.queues[q]
            idx = qm.push(job)
            env.sb.host_write(qm.desc_addr(idx), job.desc.pack())
            env.sb.expect_job(job)
        for off, val in (("ERS_P_FIELD", new.field), ("ERS_P_N", new.n), ("ERS_P_K", new.k),
                         ("ERS_P_FCR", new.fcr), ("ERS_P_PUNCT", new.punct)):
            await regs.wr(p_reg(1, R[off]), val)
        # Commit and both doorbells pipelined on the AXI4-Lite write channel, in this order.
        res = await regs.batch([("w", p_reg(1, R["ERS_P_COMMIT"]), 1),
                                ("w", q_reg(0, R["ERS_Q_SQ_TAIL"]), drv.queues[0].sq_tail),
                                ("w", q_reg(q1, R["ERS_Q_SQ_TAIL"]), drv.queues[q1].sq_tail)])
        if any(resp for _, resp in res):
            raise AssertionError(f"commit and doorbells answered {[r for _, r in res]}")
        valid_at = None
        while valid_at is None:
            st = await regs.rd(p_reg(1, R["ERS_P_STATE"]))
            if st & R["ERS_P_STATE_MASK"] == R["ERS_PS_VALID"]:
                valid_at = env.monitor.cycle
        await self.finish()
        nb = env.mem.nb

        def first_ar(job):
            for bu in env.monitor.ar:
                if bu.id == RS_COPY[0] and bu.addr // nb == job.src // nb:
                    return bu.cycle
            raise AssertionError(f"no data read of job 0x{job.tag:04x}")
        ta, tb = first_ar(a), first_ar(b)
        env.logger.info(f"profile 1 VALID seen at cycle {valid_at}; first data AR of the job on "
                        f"it {ta}, of the other queue's job {tb}")
        if not tb < ta:
            raise AssertionError(f"the other queue's job read from cycle {tb}, after the job "
                                 f"waiting on the computing profile ({ta})")
        if not tb < valid_at:
            raise AssertionError(f"the other queue's job read from cycle {tb}, only after the "
                                 f"profile was valid (seen at {valid_at})")
