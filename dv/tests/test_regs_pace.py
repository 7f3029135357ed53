"""Read-ahead allowance registers (register map, PACE_CTRL and PACE_STATUS; Architecture, "Read
pacing" and "Read-ahead allowance"). The cap is AXI_MAX_RD x 16 x AXI_DW/8 bytes, from CONFIG1.

* Reset: PACE_CTRL and PACE_STATUS read 0 before any job, and again after both resets.
* Read-back: PACE_CTRL keeps BYTES and FIXED, the bits above read zero.
* Override: with FIXED = 1, PACE_STATUS.ALLOW reads min(BYTES, cap) for BYTES of 0, 1, below,
  at, just above and far above the cap, and LAT does not move; with FIXED = 0 it reads the
  measured allowance whatever BYTES holds.
* Measurement: single-codeword decode jobs one after another, each with its copy-0 data in one
  read burst (boot: bursts one at a time), with the test memory answering every read burst a
  fixed number of cycles after its AR (checked on the bus: every copy-0 burst of the phase has
  that latency). After each phase, at FIXED = 0, ALLOW = min(cap, LAT x AXI_DW/8), and LAT
  reads that latency (the data mover chapter's measurement reads a constant latency exactly): the
  latency whose allowance is half the cap, then the one whose allowance is the cap
  (AXI_MAX_RD x 16 cycles); then a slower memory, past the cap: ALLOW is the cap and LAT reads
  the cap's latency (the chapter's sample saturates there).
* Fixed mode under traffic: a phase of jobs with FIXED = 1 keeps ALLOW at min(BYTES, cap);
  back at FIXED = 0 the allowance is the measured one again.
Every job is checked by the scoreboard."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.reg_checks import RegCheckError
from env.regmap import R, field
from env.stimulus import decode_job

# Bursts of each measuring phase: the specification's measurement takes a new latency from the
# phase's first bursts (the data mover chapter, "Measured latency"); the phase gives it this many
# at the new latency.
PHASE_BURSTS = 32


@pyuvm.test()
class RegsPaceTest(ErsBaseTest):
    budget_cycles = 3_000_000

    async def body(self):
        require_units(*DECODE_UNITS)
        env = self.env
        regs = env.regs
        ctrl_a, stat_a = R["ERS_R_PACE_CTRL"], R["ERS_R_PACE_STATUS"]
        fixed = R["ERS_PACE_FIXED"]
        copy0 = (R["ERS_RS_COPY0"],)
        bmask = R["ERS_PACE_BYTES_MASK"] << R["ERS_PACE_BYTES_SHIFT"]
        c1 = await regs.rd(R["ERS_R_CONFIG1"])
        nb = field(c1, "CONFIG1_AXI_BYTES")
        cap = field(c1, "CONFIG1_AXI_MAX_RD") * 16 * nb
        env.logger.info(f"read-ahead cap {cap} bytes ({nb}-byte bus)")
        errs = []

        async def status():
            v = await regs.rd(stat_a)
            return field(v, "PACE_ALLOW"), field(v, "PACE_LAT"), v

        async def set_ctrl(value):
            await regs.wr(ctrl_a, value)
            await env.clk.core_cycles(8)  # the allowance in use follows in the core domain

        async def expect_allow(want, what, lat=None):
            allow, got_lat, raw = await status()
            if allow != want or (lat is not None and got_lat != lat):
                errs.append(f"{what}: PACE_STATUS 0x{raw:08x} (ALLOW {allow}, LAT {got_lat}), "
                            f"expected ALLOW {want}" + ("" if lat is None else f", LAT {lat}"))
            return allow, got_lat

        def measured(lat):
            return min(cap, lat * nb)

        async def override(lat, when):
            """FIXED = 1 with BYTES below, at and above the cap; FIXED = 0 with BYTES set."""
            for nbytes in (0, 1, nb - 1, cap // 2 + 3, cap - 1, cap, cap + 1, 2 * cap + 5,
                           bmask):
                nbytes &= bmask
                await set_ctrl(fixed | nbytes)
                got = await regs.rd(ctrl_a)
                if got != fixed | nbytes:
                    errs.append(f"{when}: PACE_CTRL wrote 0x{fixed | nbytes:08x}, read "
                                f"0x{got:08x}")
                await expect_allow(min(nbytes, cap), f"{when}, FIXED with BYTES {nbytes}", lat)
            for nbytes in (cap // 2 + 3, bmask):
                await set_ctrl(nbytes)
                await expect_allow(measured(lat), f"{when}, FIXED = 0 with BYTES {nbytes}",
                                   lat)
            await set_ctrl(0)
            await expect_allow(measured(lat), f"{when}, PACE_CTRL back to 0", lat)

        # Reset values, before any job.
        for addr, name in ((ctrl_a, "PACE_CTRL"), (stat_a, "PACE_STATUS")):
            got = await regs.rd(addr)
            if got != 0:
                errs.append(f"{name} after reset: 0x{got:08x}, expected 0")
        # Read-back: writable bits only.
        for value in (0xFFFFFFFF, 0xFFFE0000, 0x0001A5A5, 0x00005A5A, 0):
            await set_ctrl(value)
            got = await regs.rd(ctrl_a)
            if got != value & (fixed | bmask):
                errs.append(f"PACE_CTRL wrote 0x{value:08x}, read 0x{got:08x}, expected "
                            f"0x{value & (fixed | bmask):08x}")
        await override(0, "before any job")

        await self.bring_up()
        prof = env.profiles[0]
        tag = [0x700]

        async def phase(latency, what):
            """Single-codeword decode jobs one at a time until PHASE_BURSTS copy-0 bursts
            have answered at `latency`; returns the bus latencies of the phase's bursts."""
            env.mem.set_read_latency(latency)
            start = env.monitor.cycle
            while len(env.monitor.read_latencies(copy0, start)) < PHASE_BURSTS:
                # Data at a 256-byte boundary: one burst per codeword where 16 beats hold it.
                env.memmap.data_ptr = (env.memmap.data_ptr + 255) // 256 * 256
                job = decode_job(env, 0, tag[0], 0, [env.rng.randint(0, prof.t)],
                                 src_misalign=0)
                tag[0] += 1
                await env.drv.submit(0, [job])
                await env.drv.run_until_done([0], interval=50)
            lats = env.monitor.read_latencies(copy0, start)
            off = sorted({x for x in lats if x != latency})
            if off:
                raise RegCheckError(f"{what}: test memory set to {latency} cycles, copy-0 "
                                    f"bursts answered after {off} cycles on the bus")
            env.logger.info(f"{what}: {len(lats)} copy-0 bursts at {latency} cycles")
            return lats

        async def check_measured(latency, what):
            allow, lat, raw = await status()
            env.logger.info(f"{what}: PACE_STATUS ALLOW {allow} LAT {lat} (memory {latency})")
            want = min(latency, cap_lat)
            if lat != want:
                errs.append(f"{what}: LAT {lat}, memory latency {latency} cycles, expected "
                            f"{want}" + (f" (the cap's latency {cap_lat})" if latency > cap_lat
                                         else ""))
            if allow != measured(lat):
                errs.append(f"{what}: ALLOW {allow} at LAT {lat}, expected min({cap}, LAT x "
                            f"{nb}) = {measured(lat)}")
            if latency > cap_lat and allow != cap:
                errs.append(f"{what}: ALLOW {allow} at a memory latency past the cap's, "
                            f"expected the cap {cap}")
            return lat

        # A latency whose allowance is half the cap, the latency whose allowance is the cap,
        # then a slower memory past it. The data mover chapter ("Latency measurement",
        # "Measured latency"): a sample counts the cycles from the AR handshake to the first R
        # handshake, saturating at the cap's latency AXI_MAX_RD x 16; at constant samples L the
        # measurement reads L.
        cap_lat = cap // nb
        slow = [cap_lat // 2, cap_lat, 5 * cap_lat // 4]
        await phase(slow[0], "first latency")
        lat = await check_measured(slow[0], "first latency")
        await override(lat, "after the first latency")
        await phase(slow[1], "the cap's latency")
        await check_measured(slow[1], "the cap's latency")
        await phase(slow[2], "slower memory")
        await check_measured(slow[2], "slower memory")

        # Fixed mode under traffic: the allowance stays BYTES (capped).
        nbytes = cap // 4 + 5
        await set_ctrl(fixed | nbytes)
        await phase(slow[0], "fixed allowance")
        allow, lat = await expect_allow(nbytes, "after jobs with FIXED = 1")
        await set_ctrl(0)
        await expect_allow(measured(lat), "FIXED = 0 after jobs with FIXED = 1", lat)
        await self.finish()

        # Both resets: the reset values again.
        await set_ctrl(fixed | 123)
        await env.clk.reset()
        for addr, name in ((ctrl_a, "PACE_CTRL"), (stat_a, "PACE_STATUS")):
            got = await regs.rd(addr)
            if got != 0:
                errs.append(f"{name} after the reset that followed the jobs: 0x{got:08x}, "
                            f"expected 0")
        if errs:
            raise RegCheckError(f"{len(errs)} check(s) failed: " + "; ".join(errs[:30]))
