"""Codewords of a job ended by a read error (the architecture chapter, "Codewords of a failed
job"; the monitor chapter's counters and trace; the error table): a 64-codeword decode job of
queue 0 gets SLVERR on the copy-0 read beat in the middle of its codeword 30 (boot: 6), while
the other queues run decode and encode jobs ahead of it and behind it and a two-codeword job
follows it in queue 0; halt on uncorrectable codewords armed from codeword 12 (boot: 1) on, the
job holding uncorrectable codewords from the error beat on. From the copy-0 bytes delivered and
the trace, the split of the job's codewords (decided before the failure, then discarded) is
derived and then demanded exactly: decisions and their trace entries, discarded decisions
traced with reason UNC_DISCARDED, every counter over the run, one AXI error entry for the
failed read command, the completion (read error, SLVERR, copy 0, zero counts; every other job,
the one behind it included, exact), nothing of a discarded codeword written, no halt on a
discarded codeword. The scenario and its checks are in the environment's discard scenario
(dv/env/discard.py)."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.discard import DiscardScenario


@pyuvm.test()
class DiscardReadErrorTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        await DiscardScenario(self, "read_error").run()
