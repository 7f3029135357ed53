"""RAM parity, write burst buffer of the completion entry channel, some beats of an entry
failing: COUNT = 1 up to the entry's beats (four at 32 bits, one at 128), so that the failing
beats of J's entry end at each of its beats in turn, with queue 0 holding a finished job's entry
before J's. The failing beats go out with WSTRB = 0 and the entry's write counts as failed (the
queue's CQ error state, ERR_CAUSE.PARITY and .JOB, PAR_ERR[3] = the failing beats); the ring
slot is J's whole entry or not owned by software (its phase bit not the current pass's), never
an entry of the current phase with bytes left unwritten. At 256 bits an entry is half a beat:
J's entry at byte 0 or 16 of its beat, the failing byte in the entry's half, in the other half
(another entry's slot) or in both (ALL); the beat leaves with WSTRB = 0, so the entry's slot and
the other half stay as they were, and every completion beat strobes exactly its entry's bytes
(env/par_cases.py, ParityCase.wbuf_cpl_partial and cpl_half_beat)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.par_cases import ParityCase


@pyuvm.test()
class ParCplPartialTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await ParityCase(self).wbuf_cpl_partial()
