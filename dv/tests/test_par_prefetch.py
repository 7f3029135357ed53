"""RAM parity, descriptor prefetch, PAR_INJ without ALL (byte 0's parity bit of each wrapper's
word): J's entry fails when popped for dispatch; J completes with status PARITY (RAM 7) and no
data traffic, the queue goes on. The tag is kept in enterprise and wide (one entry word: the tag
and the failed-fetch flag are not in its byte 0) and lost (0) in boot (byte 0 of the beat-1 array
is the tag's low byte; queue manager chapter, "RAM parity") (env/par_cases.py,
ParityCase.prefetch)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParPrefetchTest(ErsBaseTest):
    budget_cycles = 400_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).prefetch(False)
