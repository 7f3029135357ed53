"""Interrupt-output watcher: samples irq_cq, irq_error and irq_halt at every core_clk rising
edge and records each rising edge with the AXI monitor's core cycle number (one timebase for
AXI handshakes and interrupt levels). With auto_clear, a rising irq_cq[q] is acknowledged by a
W1C of its CQ_IRQ_STATUS bit, so that every interrupt event of a queue shows as its own edge
as long as events are further apart than the clear takes."""

import cocotb
from cocotb.triggers import RisingEdge

from env.regmap import R


class IrqWatcher:
    def __init__(self, env, auto_clear=0):
        self.env = env
        self.dut = env.dut
        self.nq = env.params["N_QUEUES"]
        self.auto_clear = auto_clear  # bit mask of queues whose edges are acknowledged
        self.cq_rises = {q: [] for q in range(self.nq)}
        self.error_rises = []
        self.halt_rises = []
        self._clears = []
        self._task = cocotb.start_soon(self._run())

    def cycle(self):
        return self.env.monitor.cycle

    async def _run(self):
        dut = self.dut
        prev_cq, prev_err, prev_halt = 0, 0, 0
        while True:
            await RisingEdge(dut.core_clk)
            if not dut.reg_rst_n.value or not dut.irq_cq.value.is_resolvable:
                continue
            cq = int(dut.irq_cq.value)
            err = int(dut.irq_error.value)
            halt = int(dut.irq_halt.value)
            now = self.cycle()
            rise = cq & ~prev_cq
            for q in range(self.nq):
                if rise >> q & 1:
                    self.cq_rises[q].append(now)
                    if self.auto_clear >> q & 1:
                        self._clears.append(cocotb.start_soon(
                            self.env.regs.wr(R["ERS_R_CQ_IRQ_STATUS"], 1 << q)))
            if err and not prev_err:
                self.error_rises.append(now)
            if halt and not prev_halt:
                self.halt_rises.append(now)
            prev_cq, prev_err, prev_halt = cq, err, halt

    def stop(self):
        self._task.kill()
