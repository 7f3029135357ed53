"""The requirements' corner case "back-to-back t = 16 codewords with every solver busy and the
write channel stalled", for a solver bank of any size (wide: four solvers, a t = 16 run of 32
cycles against 8 beats a codeword). A profile with n-k = 2*T_MAX in GF(2^8) (RS(255,223) at
T_MAX = 16) and a random first consecutive root is written through the registers (profile 2,
or 0 with two profiles); one job of 64 codewords with exactly t errors each runs at a memory
read latency of 2 cycles while the W channel is stalled by a fixed pattern (250 cycles free,
then 120 cycles with WREADY low, repeated), so that corrected codewords back up behind the
write port while the solvers are loaded. Every codeword's data and record from the model, byte
for byte (the scoreboard), and the whole memory at the end.

Only ers_top's ports are visible, so the load is shown from the AXI handshakes and fails the
test when it is not reached (a check that cannot run fails):
  * solvers loaded: over some K = 2 x N_SLOTS consecutive codewords (more than the codeword
    buffer holds, so the solver bank must keep up with them), the last data R handshakes are
    spaced by less than (n-k) / (N_SOLVERS - 1) cycles on average (n-k with one solver): the
    codewords arrive faster than N_SOLVERS - 1 solvers running n-k iterations each could take
    them, so all N_SOLVERS work at once;
  * write channel stalled: WVALID stayed high with WREADY low for at least 100 consecutive
    cycles while the job ran (the engine held corrected data at the port).
The figures (best K-codeword spacing, the longest W stall, the job's input rate) are logged."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.stimulus import decode_job
from model.top_model import PKGC, Profile

COUNT = 64
W_FREE = 250
W_STALLED = 120
MIN_W_STALL = 100


class WStallWatch:
    """Cycles with WVALID high and WREADY low on the manager port: the longest run and the
    total, while running."""

    def __init__(self, dut):
        self.dut = dut
        self.longest = 0
        self.total = 0
        self.run = 0
        self.on = True
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        clk = self.dut.core_clk
        while self.on:
            await RisingEdge(clk)
            if self.dut.m_axi_wvalid.value and not self.dut.m_axi_wready.value:
                self.run += 1
                self.total += 1
                self.longest = max(self.longest, self.run)
            else:
                self.run = 0


@pyuvm.test()
class DecSolverBankTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        rng = env.rng
        ns = env.params["N_SOLVERS"]
        slots = env.params["N_SLOTS"]
        t_max = env.params["T_MAX"]
        env.mem.set_read_latency(2)
        await self.bring_up()
        idx = 2 if env.params["N_PROFILES"] > 2 else 0
        prof = Profile(0, 255, 255 - 2 * t_max, fcr=rng.randrange(256))
        if not await env.drv.set_profile(idx, prof):
            raise AssertionError(f"{prof.name()} refused by the commit check")
        env.profiles[idx] = prof
        job = decode_job(env, 0, 0x5B0, idx, [prof.t] * COUNT, 0, 0)
        if not all(r.ok and r.n_err == prof.t for r in job.results):
            raise AssertionError("the model does not correct t errors in every codeword")
        watch = WStallWatch(env.dut)
        env.mem.set_periodic_stall("w", W_FREE, W_STALLED)
        await env.drv.submit(0, [job])
        await env.drv.run_until_done([0])
        watch.on = False
        env.mem.set_stalls(0)
        await self.finish()
        mon = env.monitor
        cwb = prof.cw_bytes
        last_r = []
        for c in range(COUNT):
            beat = mon.r_beat_with(job.src + (c + 1) * cwb - 1, PKGC["RS_COPY0"])
            if beat is None:
                raise AssertionError(f"codeword {c}: no R beat seen for its last byte")
            last_r.append(beat.cycle)
        k = min(2 * slots, COUNT)
        spacing = min((last_r[c + k - 1] - last_r[c]) / (k - 1) for c in range(COUNT - k + 1))
        limit = prof.nk / max(ns - 1, 1)
        first = mon.r_beat_with(job.src, PKGC["RS_COPY0"]).cycle
        rate = COUNT * cwb / (last_r[-1] - first + 1)
        env.logger.info(f"{prof.name()}, {COUNT} codewords of {prof.t} errors, {ns} solvers: "
                        f"best spacing of the last R of {k} consecutive codewords "
                        f"{spacing:.2f} cycles (load needs < {limit:.2f}); longest W stall "
                        f"with WVALID high {watch.longest} cycles, {watch.total} in all; "
                        f"input {rate:.2f} B/cycle over the job")
        errs = []
        if spacing >= limit:
            errs.append(f"solvers not loaded: {k} consecutive codewords arrived "
                        f"{spacing:.2f} cycles apart at best, {limit:.2f} or more "
                        f"({ns - 1} solver(s) would keep up)")
        if watch.longest < MIN_W_STALL:
            errs.append(f"write channel not stalled with data waiting: longest WVALID-high "
                        f"WREADY-low run {watch.longest} cycles < {MIN_W_STALL}")
        if errs:
            raise AssertionError("corner case not reached: " + "; ".join(errs))
