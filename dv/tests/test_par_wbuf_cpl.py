"""RAM parity, write burst buffer of the completion entry channel: every beat of the next entry
written after the arm (COUNT = the entry's beats) is J's and fails; the beats go out with
WSTRB = 0, one report each, and the entry's write counts as failed: the queue enters its CQ
error state (queue manager chapter, "Errors and abort"; Q_STATUS.CQ_ERROR), no job fails, the
ring slot stays as software left it (env/par_cases.py, ParityCase.wbuf_cpl)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParWbufCplTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).wbuf_cpl()
