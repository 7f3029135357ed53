"""Rebuild rate and latency of RS(255,239) with 16 erased positions (enterprise profile 0, no
backpressure, memory read latency 2 cycles as the decode figures), as the specification's
rebuild targets measure them (Architecture, "Rebuild path"): one job of 64 contiguous
codewords, every one missing the same 16 random positions: input bytes per cycle = 64 x 255 B
/ cycles from the job's first to last data R handshake (target >= 14); last data R handshake
of a codeword to the W handshake of its first byte, worst of the 64 and of an isolated
one-codeword job (target <= 32 cycles). Figures in perf_rbd.json in the simulation's build
folder; a missed target fails the test."""

import pyuvm

from env.base_test import ErsBaseTest
from env.perf import rebuild_perf
from model.top_model import Profile


@pyuvm.test()
class RbdPerfTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        await rebuild_perf(self, 0, Profile(0, 255, 239), 16, 14.0, 32, "perf_rbd.json")
