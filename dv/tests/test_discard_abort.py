"""Codewords of an aborted job (the architecture chapter, "Codewords of a failed job"; the
monitor chapter's counters and trace; the queue manager's abort): a 64-codeword decode job of
queue 0, with a two-codeword job behind it, aborted once its codeword 24 (boot: 3) has been
written, while the other queues run decode and encode jobs ahead of it and behind it; halt on
uncorrectable codewords armed at the abort, the job holding uncorrectable codewords just after
the abort point. From the copy-0 bytes delivered and the trace, the split of each aborted job's
codewords (decided before the abort, then discarded) is derived and then demanded exactly:
decisions and their trace entries, discarded decisions traced with reason UNC_DISCARDED, every
counter over the run, the AXI error entries of the reads cut short, completions (both jobs
aborted, zero counts; every other job exact), nothing of a discarded codeword written, no halt
on a discarded codeword. After the abort, queue 0 runs a new job. The scenario and its checks
are in the environment's discard scenario (dv/env/discard.py)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.discard import DiscardScenario


@pyuvm.test()
class DiscardAbortTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await DiscardScenario(self, "abort").run()
