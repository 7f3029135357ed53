"""Rebuild rate of RS(255,223) with 32 erased positions (e = n-k; written to profile 2 through
the registers, no backpressure, memory read latency 2 cycles), as the specification's rebuild
targets measure it (Architecture, "Rebuild path"): one job of 64 contiguous codewords, input
bytes per cycle = 64 x 255 B / cycles from the job's first to last data R handshake (target
>= 14 in enterprise, twice that in wide: env/perf.py, TARGETS). Figures in perf_rbd_223.json in
the simulation's build folder; a missed target fails the test."""

import pyuvm

from env.base_test import ErsBaseTest
from env.perf import rebuild_perf, target
from model.top_model import Profile


@pyuvm.test()
class RbdPerf223Test(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        await rebuild_perf(self, 2, Profile(0, 255, 223), 32, target(self.env, "rbd223_bpc"),
                           None, "perf_rbd_223.json")
