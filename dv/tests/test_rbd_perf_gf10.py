"""Rebuild rate of RS(528,514) in GF(2^10) with 14 erased positions (e = n-k; enterprise
profile 1, no backpressure, memory read latency 2 cycles), as the specification's rebuild
targets measure it (Architecture, "Rebuild path"): one job of 64 contiguous codewords, input
bytes per cycle = 64 x 660 B / cycles from the job's first to last data R handshake (target
>= 12). Figures in perf_rbd_gf10.json in the simulation's build folder; a missed target fails
the test."""

import pyuvm

from env.base_test import ErsBaseTest
from env.perf import rebuild_perf
from model.top_model import Profile


@pyuvm.test()
class RbdPerfGf10Test(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        await rebuild_perf(self, 1, Profile(1, 528, 514), 14, 12.0, None, "perf_rbd_gf10.json")
