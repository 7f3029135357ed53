"""ers_ram_1r1w with PARITY = 0: nothing is stored beside the word and rd_perr stays 0, also
with injections loaded for its own RAM number; every word reads back as written."""

import pyuvm

from ram_base_test import RamBaseTest


@pyuvm.test()
class RamNoParityTest(RamBaseTest):
    scope = "r2n"
    kind = "1r1w"

    async def body(self):
        drv = self.drv
        if drv.parity:
            drv.errors.append("harness instance r2n is built with parity")
        await self.write_all()
        for inj in ((drv.par_id, 1, 0), (drv.par_id, 5, 1), (drv.par_id, 255, 1)):
            await drv.cycle(inj=inj)
            await self.random_traffic(200, 0.7, 0.7)
        if drv.failing_reads:
            drv.errors.append(f"the model expects {drv.failing_reads} failing reads")
