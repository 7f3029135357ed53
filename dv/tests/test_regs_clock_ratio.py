"""Register accesses across the clock crossing with reg_clk and core_clk at several frequency
ratios and phases (core faster and slower than reg, equal in and out of phase, non-integer
ratios): after a reset at each setting, identification and configuration reads, SCRATCH
write/read patterns, pipelined mixed accesses and SLVERR on an unmapped address."""

import pyuvm

from env.base_test import ErsBaseTest
from env.clocks import CLOCK_SETTINGS
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import (RegCheckError, check_batch, check_irq_pins, check_reset,
                            check_slverr, settle_irq)
from env.regmap import R, global_regs, unmapped_addresses


@pyuvm.test()
class RegsClockRatioTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        env = self.env
        regs = env.regs
        specs = [s for s in global_regs(env.params) if not s.volatile]
        bad = unmapped_addresses(env.params)
        for core_ps, reg_ps, phase in CLOCK_SETTINGS:
            where = f"core {core_ps} ps, reg {reg_ps} ps, phase {phase} ps"
            env.logger.info(f"clock setting: {where}")
            await env.clk.start(core_ps, reg_ps, phase)
            await env.clk.reset()
            try:
                for spec in specs:
                    await check_reset(regs, spec)
                for _ in range(4):
                    v = env.rng.getrandbits(32)
                    await regs.wr(R["ERS_R_SCRATCH"], v)
                    got = await regs.rd(R["ERS_R_SCRATCH"])
                    if got != v:
                        raise RegCheckError(f"SCRATCH wrote 0x{v:08x}, read 0x{got:08x}")
                vals = [env.rng.getrandbits(32) for _ in range(6)]
                ops, exp = [], []
                for v in vals:
                    ops += [("w", R["ERS_R_SCRATCH"], v), ("r", R["ERS_R_ID"]),
                            ("r", bad[env.rng.randrange(len(bad))])]
                    exp += [(None, OKAY), (R["ERS_ID_VALUE"], OKAY), (None, SLVERR)]
                await check_batch(regs, ops, exp)
                if await regs.rd(R["ERS_R_SCRATCH"]) != vals[-1]:
                    raise RegCheckError("SCRATCH is not the last pipelined write")
                await check_slverr(regs, bad[env.rng.randrange(len(bad))])
                await settle_irq(env.dut)
                check_irq_pins(env.dut, when="after the accesses")
            except RegCheckError as exc:
                raise RegCheckError(f"{where}: {exc}") from None
        await env.clk.start()
        await env.clk.reset()
