"""RS(255,239) decode rate at a memory read latency of 192 cycles (the specification's data mover
section: the decode figures hold at any memory latency that AXI_MAX_RD bursts can cover;
Architecture, "Read-ahead allowance": at any memory latency that the reads outstanding cover).
In enterprise AXI_MAX_RD = 16 bursts of 16 beats hold 256 beats, so they cover 192 cycles of
latency with 64 beats to spare, and the read-ahead allowance's cap (AXI_MAX_RD x 16 beats) is
above it. Measured as DecPerfTest measures it (the specification's targets table: 64 x 255 B
over the cycles from the job's first to last data R handshake, R handshakes over the same
cycles, worst codeword latency and an isolated one), with the test memory answering every read
burst 192 cycles after its AR; the targets are the configuration's (env.perf.TARGETS)."""

import pyuvm

import tests.test_dec_perf as dec_perf


@pyuvm.test()
class DecPerfLat192Test(dec_perf.DecPerfTest):
    read_latency = 192
    json_name = "perf_dec_lat192.json"
