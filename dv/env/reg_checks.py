"""Register checks shared by the register tests: reset value, access type (RO, RW, W1C, WO) of
one register, SLVERR on an address, the interrupt outputs, and a batch of pipelined accesses."""

from cocotb.triggers import ClockCycles

from env.reg_agent import OKAY, SLVERR


class RegCheckError(AssertionError):
    pass


def _fail(msg):
    raise RegCheckError(msg)


async def check_reset(regs, spec):
    value, resp = await regs.read(spec.addr)
    if resp != OKAY:
        _fail(f"{spec.name} (0x{spec.addr:04x}): read response {resp}, expected OKAY")
    if value != spec.reset:
        _fail(f"{spec.name} (0x{spec.addr:04x}): reset value 0x{value:08x}, expected "
              f"0x{spec.reset:08x}")


async def check_access(regs, spec, rng, restore=None):
    """Exercise the access type; leave the register at `restore` (default: its reset value)."""
    a = spec.addr
    name = f"{spec.name} (0x{a:04x})"
    restore = spec.reset if restore is None else restore
    if spec.access == "RO":
        before = await regs.rd(a)
        for pattern in (~before & 0xFFFFFFFF, 0xFFFFFFFF, 0):
            resp = await regs.write(a, pattern)
            if resp != OKAY:
                _fail(f"{name}: write to a read-only register answered {resp}, expected OKAY")
            after = await regs.rd(a)
            if after != before and not spec.volatile:
                _fail(f"{name}: read-only register changed by a write of 0x{pattern:08x}: "
                      f"0x{before:08x} -> 0x{after:08x}")
            if spec.volatile and (after ^ before) & ~spec.mask & 0xFFFFFFFF:
                _fail(f"{name}: bits outside 0x{spec.mask:08x} changed by a write")
    elif spec.access == "RW":
        held = await regs.rd(a)
        for pattern in (0xFFFFFFFF, 0, 0xA5A5A5A5, 0x5A5A5A5A, rng.getrandbits(32)):
            refused = bool(spec.refuse and spec.refuse(pattern))
            resp = await regs.write(a, pattern)
            got = await regs.rd(a)
            want = held if refused else pattern & spec.mask
            if resp != (SLVERR if refused else OKAY):
                _fail(f"{name}: write of 0x{pattern:08x} answered {resp}, expected "
                      f"{'SLVERR (refused value)' if refused else 'OKAY'}")
            if got != want:
                _fail(f"{name}: wrote 0x{pattern:08x}, read 0x{got:08x}, expected "
                      f"0x{want:08x} (writable bits 0x{spec.mask:08x}"
                      f"{', write refused' if refused else ''})")
            held = want
        if spec.refuse and spec.refuse(restore):
            return  # the reset value cannot be written back: the last accepted value stays
        await regs.wr(a, restore)
        if await regs.rd(a) != restore & spec.mask:
            _fail(f"{name}: not restored to 0x{restore:08x}")
    elif spec.access == "W1C":
        before = await regs.rd(a)
        await regs.wr(a, 0)
        if await regs.rd(a) != before:
            _fail(f"{name}: writing 0 to a W1C register changed it")
        await regs.wr(a, 0xFFFFFFFF)
        got = await regs.rd(a)
        if got & ~before & 0xFFFFFFFF:
            _fail(f"{name}: writing ones set bits 0x{got & ~before:08x} of a W1C register")
        if got & spec.mask & before and not spec.volatile:
            _fail(f"{name}: writing ones did not clear 0x{got & before:08x}")
    elif spec.access == "WO":
        got = await regs.rd(a)
        if got != 0:
            _fail(f"{name}: write-only register reads 0x{got:08x}, expected 0")
    elif spec.access == "DB":
        pass  # doorbells start work: covered by the traffic tests
    else:
        raise ValueError(spec.access)


async def check_slverr(regs, addr, what="unmapped"):
    value, resp = await regs.read(addr)
    if resp != SLVERR:
        _fail(f"read of {what} address 0x{addr:04x}: response {resp}, expected SLVERR")
    resp = await regs.write(addr, 0xDEADBEEF)
    if resp != SLVERR:
        _fail(f"write of {what} address 0x{addr:04x}: response {resp}, expected SLVERR")


def check_irq_pins(dut, cq=0, error=0, halt=0, when=""):
    got = (int(dut.irq_cq.value), int(dut.irq_error.value), int(dut.irq_halt.value))
    if got != (cq, error, halt):
        _fail(f"interrupt outputs {when}: irq_cq=0x{got[0]:x} irq_error={got[1]} "
              f"irq_halt={got[2]}, expected 0x{cq:x}/{error}/{halt}")


async def settle_irq(dut, reg_cycles=8):
    """Wait long enough for a core-domain level to reach the reg_clk interrupt outputs."""
    await ClockCycles(dut.reg_clk, reg_cycles)
    await ClockCycles(dut.core_clk, 8)


async def check_batch(regs, ops, expect):
    """ops as RegAgent.batch; expect: [(value or None, resp)] (value None: not compared)."""
    got = await regs.batch(ops)
    for i, (op, (gv, gr), (ev, er)) in enumerate(zip(ops, got, expect)):
        if gr != er or (ev is not None and gv != ev):
            _fail(f"pipelined access {i} {op[0]} 0x{op[1]:04x}: got "
                  f"{'-' if gv is None else hex(gv)}/{gr}, expected "
                  f"{'-' if ev is None else hex(ev)}/{er}")


class Collect:
    """Runs register checks one after another and keeps every failure, so that one run reports
    all of them: `await col.run(check(...))`, then `col.done()` raises with the list."""

    def __init__(self, limit=20):
        self.errs = []
        self.limit = limit

    async def run(self, coro):
        try:
            await coro
        except AssertionError as exc:  # check failures and unexpected register responses
            self.errs.append(str(exc))

    def done(self):
        if self.errs:
            more = len(self.errs) - self.limit
            shown = self.errs[:self.limit] + ([f"... {more} more"] if more > 0 else [])
            _fail(f"{len(self.errs)} register check(s) failed: " + "; ".join(shown))
