"""RAM parity, codeword buffer: the next buffer row written after the arm (engine idle) is row 0
of J's first codeword, read for its release; J fails with status PARITY (RAM 4), so the
codeword is never reported correct; encode jobs run beside J, decode jobs after it
(env/par_cases.py, ParityCase.decoder_ram)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParCbufTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).decoder_ram("CBUF")
