"""Helpers of the RAM parity tests (Architecture, "RAM parity"; the register map chapter:
ERR_CAUSE.PARITY, PAR_CAPTURE, PAR_INJ, the counters PAR_ERR[r] at 96+r, trace entry word 1 bit
15 PERR): software access to the injection, the capture, the counters and the error cause and
interrupt; a gate in the test memory's read process that holds one chosen R beat back, so that
an injection armed meanwhile lands exactly on that beat's write into the reorder buffer; and
the checks every parity test makes after its traffic (one report of the RAM, none of any
other, the capture, the cause, the interrupt, and their clearing)."""

from cocotb.triggers import ClockCycles, Event

from env.err_tools import RS_COPY, RS_DESC
from env.regmap import M, R, cnt_addr
from env.reg_checks import settle_irq
from model.top_model import PAR, PAR_RAMS, PKGC

N_PAR_RAMS = PKGC["N_PAR_RAMS"]
PARITY = R["ERS_ERR_PARITY"]
JOB = R["ERS_ERR_JOB"]


def par_counter(ram):
    """Counter index of PAR_ERR[ram]."""
    return M["CNT_PAR"] + ram


class ParityAccess:
    def __init__(self, env):
        self.env = env
        self.regs = env.regs

    async def arm(self, ram, count=1, all_bytes=False):
        """Load RAM `ram`'s wrappers: invert the stored parity of their next `count` writes
        (byte 0's bit, or every byte's with all_bytes); count 0 cancels. Returns the AXI
        monitor's cycles at the write's issue and response."""
        v = (ram << M["PINJ_RAM_LSB"] | int(all_bytes) << M["PINJ_ALL_BIT"]
             | count << M["PINJ_COUNT_LSB"] | 1 << M["PINJ_ARM_BIT"])
        c0 = self.env.monitor.cycle
        await self.regs.wr(M["R_PAR_INJ"], v)
        # The monitor's broadcast takes one register stage behind the register write.
        await ClockCycles(self.env.dut.core_clk, 4)
        return c0, self.env.monitor.cycle

    async def cancel(self, ram):
        return await self.arm(ram, 0)

    async def capture(self):
        v = await self.regs.rd(R["ERS_R_PAR_CAPTURE"])
        return {"valid": v >> R["ERS_PARCAP_VALID_BIT"] & 1,
                "ram": v >> R["ERS_PARCAP_RAM_LSB"] & R["ERS_PARCAP_RAM_MASK"],
                "addr": v >> R["ERS_PARCAP_ADDR_LSB"] & R["ERS_PARCAP_ADDR_MASK"], "raw": v}

    async def snap_counters(self):
        """Snapshot and clear every counter; the PAR_ERR[r] values of the snapshot."""
        await self.regs.wr(M["R_MON_CTRL"], 1 << M["MON_SNAP_BIT"])
        return [await self.regs.rd(cnt_addr(par_counter(r))) for r in range(N_PAR_RAMS)]

    async def start(self):
        """At the start of a test (after the bring-up): the error interrupt enabled, nothing
        captured, no parity cause, the counters cleared by a snapshot."""
        await self.regs.wr(R["ERS_R_IRQ_ENABLE"], R["ERS_IRQ_ERROR"])
        cap = await self.capture()
        cause = await self.regs.rd(R["ERS_R_ERR_CAUSE"])
        if cap["raw"] or cause & PARITY:
            raise AssertionError(f"before any injection: PAR_CAPTURE 0x{cap['raw']:08x}, "
                                 f"ERR_CAUSE 0x{cause:x}")
        await self.snap_counters()


class ReadGate:
    """Holds the first R beat of read stream `rid` at bus word `word` inside the test memory's
    read process (before the beat enters the R channel), so that every earlier beat is
    delivered and this one is the next write into the reorder buffer; release() lets it go."""

    def __init__(self, env):
        self.env = env
        mem = env.mem
        self.mem = mem
        ch = mem.ram.read_if.r_channel
        self._send = ch.send
        ch.send = self._gated
        self.target = None
        self.held = Event()
        self.go = Event()

    def hold(self, rid, word):
        self.target = (rid, word // self.mem.nb * self.mem.nb % self.mem.size)
        self.held.clear()
        self.go.clear()

    async def _gated(self, r):
        cur = self.mem._rd
        if self.target is not None and cur is not None:
            word = (self.mem._word(cur[1]) + cur[3] * self.mem.nb) % self.mem.size
            if (cur[0], word) == self.target:
                self.target = None
                self.held.set()
                await self.go.wait()
        await self._send(r)

    async def wait_held(self, limit=100_000):
        """Wait until the beat is held and every earlier beat has been delivered."""
        waited = 0
        while not self.held.is_set():
            await ClockCycles(self.env.dut.core_clk, 4)
            waited += 4
            if waited > limit:
                raise AssertionError(f"R beat {self.target} not reached in {limit} cycles")
        await ClockCycles(self.env.dut.core_clk, 16)

    def release(self):
        self.go.set()


def first_r_after(mon, cycle):
    """The first R beat handshaken after `cycle`."""
    return next((b for b in mon.r if b.cycle > cycle), None)


async def wait_until(env, cond, what, limit=200_000):
    waited = 0
    while not cond():
        await ClockCycles(env.dut.core_clk, 4)
        waited += 4
        if waited > limit:
            raise AssertionError(f"{what}: not seen within {limit} cycles")


async def check_parity_report(env, par, rams, counts=None, job_error=True, addr=None,
                              capture_rams=None):
    """After the traffic: PAR_ERR[r] (snapshot) is counts[r] for the RAMs in `counts` (default:
    1 for each RAM of `rams`), a range (lo, hi) allowed as well, and 0 for every other RAM;
    PAR_CAPTURE is valid with its RAM among `capture_rams` (default `rams`) and, when the
    specification fixes it, address `addr`; ERR_CAUSE.PARITY, ERR_CAUSE.JOB when `job_error`
    (else JOB clear), IRQ_STATUS.ERROR and the irq_error output are set. Then clearing
    ERR_CAUSE.PARITY clears PAR_CAPTURE.VALID (and the bit), clearing IRQ_STATUS.ERROR drops
    irq_error. Returns the list of mismatches (empty: all as specified)."""
    regs = env.regs
    errs = []
    counts = {r: 1 for r in rams} if counts is None else counts
    got = await par.snap_counters()
    for r in range(N_PAR_RAMS):
        want = counts.get(r, 0)
        lo, hi = want if isinstance(want, tuple) else (want, want)
        if not lo <= got[r] <= hi:
            errs.append(f"PAR_ERR[{r}] ({PAR_RAMS[r]}) = {got[r]}, expected "
                        f"{lo if lo == hi else f'{lo}..{hi}'}")
    cap = await par.capture()
    capture_rams = rams if capture_rams is None else capture_rams
    if not cap["valid"] or cap["ram"] not in capture_rams:
        errs.append(f"PAR_CAPTURE 0x{cap['raw']:08x}: VALID with RAM in "
                    f"{[PAR_RAMS[r] for r in capture_rams]} expected")
    elif addr is not None and cap["addr"] != addr:
        errs.append(f"PAR_CAPTURE address {cap['addr']}, expected {addr}")
    cause = await regs.rd(R["ERS_R_ERR_CAUSE"])
    irq = await regs.rd(R["ERS_R_IRQ_STATUS"])
    await settle_irq(env.dut)
    pin = int(env.dut.irq_error.value)
    want_cause = PARITY | (JOB if job_error else 0)
    if cause & (PARITY | JOB) != want_cause:
        errs.append(f"ERR_CAUSE 0x{cause:x}: PARITY{' and JOB' if job_error else ', not JOB,'} "
                    f"expected")
    if not irq & R["ERS_IRQ_ERROR"] or not pin:
        errs.append(f"IRQ_STATUS 0x{irq:x}, irq_error {pin}: the error interrupt expected")
    # Clearing: the cause's W1C clears the capture's VALID.
    await regs.wr(R["ERS_R_ERR_CAUSE"], cause)
    cause2 = await regs.rd(R["ERS_R_ERR_CAUSE"])
    cap2 = await par.capture()
    if cause2 & PARITY or cap2["valid"]:
        errs.append(f"after the W1C of ERR_CAUSE 0x{cause:x}: ERR_CAUSE 0x{cause2:x}, "
                    f"PAR_CAPTURE 0x{cap2['raw']:08x} (PARITY and VALID clear expected)")
    await regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_ERROR"])
    await settle_irq(env.dut)
    if await regs.rd(R["ERS_R_IRQ_STATUS"]) & R["ERS_IRQ_ERROR"] or int(env.dut.irq_error.value):
        errs.append("IRQ_STATUS.ERROR or irq_error still set after the W1C")
    env.logger.info(f"PARITY counters {dict(zip(PAR_RAMS, got))}, capture 0x{cap['raw']:08x}, "
                    f"ERR_CAUSE 0x{cause:x}")
    return errs


__all__ = ["PAR", "PAR_RAMS", "RS_COPY", "RS_DESC", "ParityAccess", "ReadGate",
           "check_parity_report", "first_r_after", "par_counter", "wait_until"]
