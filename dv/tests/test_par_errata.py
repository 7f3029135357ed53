"""RAM parity, errata store: the next errata row written after the arm is row 0 of J's first
codeword, read at its release because the codeword is correctable (any errata row read for
release counts, whatever its values); J fails with status PARITY (RAM 5)
(env/par_cases.py, ParityCase.decoder_ram)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParErrataTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).decoder_ram("ERRATA")
