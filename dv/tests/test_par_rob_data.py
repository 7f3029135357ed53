"""RAM parity, read reorder buffer, data stream (Architecture, "RAM parity"): the first copy-0
beat of a three-codeword decode job J fails its parity check when delivered to the packer. The
test memory holds that beat back in its read process after J's descriptor was delivered, and
PAR_INJ (reorder buffer, COUNT 1) is armed meanwhile, so the injected write is exactly that
beat's. J completes once with status PARITY, RAM 0, counts zero; the other queue's jobs before
and after it and J2 behind it are exact; PAR_ERR[0] = 1, PAR_CAPTURE RAM 0, ERR_CAUSE.PARITY,
the error interrupt and their clearing (env/par_cases.py, ParityCase.rob_data)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParRobDataTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).rob_data()
