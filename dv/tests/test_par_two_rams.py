"""RAM parity, errors in two RAMs of one job: codeword buffer and errata store both armed, row 0
of J's first codeword fails in both and both are read in one release cycle: one completion
with status PARITY naming either RAM, both counters 1, the capture the lower RAM number
(env/par_cases.py, ParityCase.two_rams)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParTwoRamsTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).two_rams()
