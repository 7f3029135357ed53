"""RAM parity, write burst buffer of the status record channel: armed with the engine idle, the
next write into the buffer is J's first status record, while encode jobs (no records) of the
other queue run beside J; the beat goes out with WSTRB = 0 and J fails with status PARITY
(RAM 2); the other jobs are exact (env/par_cases.py, ParityCase.wbuf_rec)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParWbufRecTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).wbuf_rec()
