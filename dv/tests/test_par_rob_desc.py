"""RAM parity, read reorder buffer, descriptor stream: armed with the engine idle, the next
reorder-buffer write is the first beat of J's descriptor. No job report: the descriptor
completes as a failed fetch does (tag 0) with status PARITY (RAM 0) and no data traffic; J2
behind it and the other queue's jobs are exact; the counter, capture, cause and interrupt as
in every parity test (env/par_cases.py, ParityCase.rob_desc)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParRobDescTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).rob_desc()
