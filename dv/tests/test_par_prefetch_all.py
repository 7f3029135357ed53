"""RAM parity, descriptor prefetch, PAR_INJ with ALL: every byte of J's entry fails, the bytes
holding the tag too, so J completes with status PARITY (RAM 7) and tag 0, no data traffic; the
queue goes on (env/par_cases.py, ParityCase.prefetch)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParPrefetchAllTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).prefetch(True)
