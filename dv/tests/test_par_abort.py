"""RAM parity during an abort of the same queue: a reorder-buffer parity error on J's codeword 2
and a Q_CTRL.ABORT of J's queue at the same time; one completion for J, ABORTED or PARITY by
the first-error rule; the jobs behind J aborted; the injection cancelled (COUNT 0) after the
abort; the queue runs again (env/par_cases.py, ParityCase.abort)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParAbortTest(ErsBaseTest):
    budget_cycles = 500_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).abort()
