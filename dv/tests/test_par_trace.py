"""RAM parity, trace RAM: the next trace entry written after the arm fails; one window read of
its word 1 shows PERR (bit 15) and makes the one report (PAR_ERR[8] = 1, PAR_CAPTURE RAM 8
with the entry's index as its word address, ERR_CAUSE.PARITY, not JOB); no job is affected
(env/par_cases.py, ParityCase.trace)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParTraceTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).trace()
