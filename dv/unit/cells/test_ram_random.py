"""RAM wrappers (ers_ram_1r1w, ers_ram_1p; flip-flop and macro sizes): random writes and reads
against the model, no injection: every word reads back as written, rd_perr = 0, and rd_data
and rd_perr hold the last read's word through cycles without a read (and through writes of the
single-port wrapper). Then the injection reset: a word written before a reset reads back after
it."""

import pyuvm

from ram_base_test import RAM_SCOPES, RamBaseTest


class RamRandomTest(RamBaseTest):
    async def body(self):
        drv = self.drv
        await self.write_all()
        for p_wr, p_rd in ((0.5, 0.5), (0.9, 0.9), (0.1, 0.9), (0.9, 0.1), (0.3, 0.3)):
            await self.random_traffic(400, p_wr, p_rd)
        await drv.reset()
        for a in self.rng.sample(range(drv.depth), min(drv.depth, 16)):
            await drv.cycle(rd=a)
            await drv.cycle()
        if drv.failing_reads:
            drv.errors.append(f"the model expects {drv.failing_reads} failing reads without "
                              f"an injection")


for _scope, _kind in RAM_SCOPES:
    pyuvm.test()(type(f"RamRandomTest_{_scope}", (RamRandomTest,),
                      {"scope": _scope, "kind": _kind, "__module__": __name__}))
