"""RAM parity, write burst buffer of the codeword data channel: armed with the engine idle, the
next write into the buffer is J's first data beat; it goes out with WSTRB = 0 and J fails with
status PARITY (RAM 1), its later bursts without strobes; the other jobs are exact
(env/par_cases.py, ParityCase.wbuf)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import WC_DATA
from env.par_cases import ParityCase


@pyuvm.test()
class ParWbufDataTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).wbuf("WBUF_DATA", WC_DATA)
