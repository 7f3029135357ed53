"""Queue registers (queue manager range, 0x40 per queue): reset value and access type of every
register of every queue, RO registers (SQ head, CQ tail, status) not written, base-address low
bits read as zero, ring sizes below 2 refused (SLVERR, no effect), doorbells refused at or
above the ring size, a size write clearing the ring's pointers, CTRL's enable the only
writable bit, SLVERR past the last queue and on the unused offset."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import require_units
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import (Collect, RegCheckError, check_access, check_reset,
                            check_slverr)
from env.regmap import R, q_reg, queue_regs


async def check_doorbells(regs, q):
    """Doorbells of a disabled queue (nothing is fetched): a value below the ring size is
    taken (bits 31:16 ignored), a value not below it refused with no effect; writing the size
    clears the ring's pointers (the queue manager's chapter)."""
    for size_off, db_off, ptr_off in (("ERS_Q_SQ_SIZE", "ERS_Q_SQ_TAIL", "ERS_Q_SQ_HEAD"),
                                      ("ERS_Q_CQ_SIZE", "ERS_Q_CQ_HEAD", "ERS_Q_CQ_TAIL")):
        size_a, db_a, ptr_a = (q_reg(q, R[o]) for o in (size_off, db_off, ptr_off))
        name = f"Q{q}_{db_off[6:]}"
        await regs.wr(size_a, 8)
        held = 0
        for value, refused, want in ((5, False, 5), (8, True, 5), (0xFFFF, True, 5),
                                     (0x00010007, False, 7)):
            resp = await regs.write(db_a, value)
            got = await regs.rd(db_a)
            if resp != (SLVERR if refused else OKAY) or got != want:
                raise RegCheckError(f"{name} with ring size 8: wrote 0x{value:08x}, response "
                                    f"{resp}, reads {got}; expected "
                                    f"{'SLVERR' if refused else 'OKAY'} and {want}")
            held = got
        await regs.wr(size_a, 8)
        got = await regs.rd(db_a)
        ptr = await regs.rd(ptr_a)
        if got != 0 or ptr != 0:
            raise RegCheckError(f"{name} = {got}, {ptr_off[6:]} = {ptr} after the size write "
                                f"(was {held}); both expected 0")


async def check_ctrl(regs, q):
    """Enable with an empty ring (nothing to fetch), then disable; the other bits, abort
    excepted, are not writable."""
    ctrl = q_reg(q, R["ERS_Q_CTRL"])
    for value, want in ((R["ERS_QCTRL_ENABLE"], R["ERS_QCTRL_ENABLE"]), (0, 0),
                        (0xFFFFFFFC, 0)):
        await regs.wr(ctrl, value)
        got = await regs.rd(ctrl)
        if got != want:
            raise RegCheckError(f"Q{q}_CTRL: wrote 0x{value:08x}, read 0x{got:08x}, "
                                f"expected 0x{want:08x}")


@pyuvm.test()
class RegsQueueTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units("regs", "qm")
        env = self.env
        regs = env.regs
        nq = env.params["N_QUEUES"]
        col = Collect()
        for q in range(nq):
            for spec in queue_regs(q):
                await col.run(check_reset(regs, spec))
        for q in range(nq):
            for spec in queue_regs(q):
                if spec.name.endswith("_CTRL"):
                    continue  # enable and abort start work: exercised below with care
                await col.run(check_access(regs, spec, env.rng))
            await col.run(check_doorbells(regs, q))
            await col.run(check_ctrl(regs, q))
            await col.run(check_reset(regs, [s for s in queue_regs(q)
                                             if s.name.endswith("_STATUS")][0]))
        await col.run(check_slverr(regs, q_reg(0, 0x3C)))
        if nq < 64:
            await col.run(check_slverr(regs, q_reg(nq, 0)))
        col.done()
