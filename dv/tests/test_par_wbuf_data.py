"""RAM parity, write burst buffer of the codeword data channel: the injection (COUNT 255, armed
with the engine idle) covers J's data beats; WREADY is held low at J's first data burst so that
its later beats are written into the buffer RAM and read from it (a beat handed to W from the
bypass is not checked); J fails with status PARITY (RAM 1), at least one of its W beats goes out
with WSTRB = 0 and PAR_ERR[1] counts at least one; the injection is cancelled once J completed,
then the other jobs run exact (env/par_cases.py, ParityCase.wbuf_data)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParWbufDataTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).wbuf_data()
