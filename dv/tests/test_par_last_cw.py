"""RAM parity in the last codeword of a job: the reorder-buffer write of the first beat wholly
inside codeword 2 of a three-codeword decode job fails (the memory holds that beat back until
PAR_INJ is armed); the earlier codewords may have been decided and written, the job still
completes once with status PARITY (RAM 0) and zero counts, nothing of the last codeword is
reported correct (env/par_cases.py, ParityCase.rob_data)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParLastCodewordTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).rob_data(cw=2)
