"""RAM parity, Chien erasure flags: J is a decode job with an erasure bitmap; the next flag
entry written after the arm is J's first codeword's first pair row, read by the decision scan:
the decision carries discard and J fails with status PARITY (RAM 6)
(env/par_cases.py, ParityCase.decoder_ram)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParEflagsTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).decoder_ram("EFLAGS")
