"""Memory of the engine's AXI4 manager port: cocotbext-axi AxiRam over one byte array, with
random stalls on every channel (AR/AW/W ready, R/B valid gaps that make random read and write
latency and backpressure) and scheduled SLVERR/DECERR responses for address ranges."""

import random
from dataclasses import dataclass

from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.constants import AxiResp


@dataclass
class ErrorRule:
    side: str  # "r" or "w"
    lo: int  # byte address range [lo, hi) matched against each beat's bytes
    hi: int
    resp: int  # AxiResp.SLVERR or AxiResp.DECERR
    count: int = 1  # beats that get the error (then the rule is spent); -1: every beat
    hits: int = 0


def pause_pattern(rng, prob, max_run):
    """Infinite pause generator: with probability prob start a pause of 1..max_run cycles."""
    while True:
        if prob and rng.random() < prob:
            for _ in range(rng.randint(1, max_run)):
                yield True
        else:
            yield False


class ErsMemory:
    """AxiRam on m_axi_* with stall and error injection; `mem` is the backing bytearray."""

    def __init__(self, dut, size, seed):
        self.size = size
        self.rng = random.Random(seed)
        self.mem = bytearray(self.rng.randbytes(size))  # random background
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.ram = AxiRam(bus, dut.core_clk, dut.core_rst_n, reset_active_level=False,
                          mem=self.mem)
        self.rules = []
        self.errors_given = []  # (side, address, resp)
        self._rresp = None
        self._bresp = None
        rd, wr = self.ram.read_if, self.ram.write_if
        rd._read = self._read
        wr._write = self._write
        r_send = rd.r_channel.send
        b_send = wr.b_channel.send

        async def r_send_err(r):
            if self._rresp is not None:
                r.rresp = self._rresp
                self._rresp = None
            await r_send(r)

        async def b_send_err(b):
            if self._bresp is not None:
                b.bresp = self._bresp
                self._bresp = None
            await b_send(b)

        rd.r_channel.send = r_send_err
        wr.b_channel.send = b_send_err

    # -------------------------------------------------------------- stalls
    def set_stalls(self, prob=0.0, max_run=4, channels=("ar", "r", "aw", "w", "b"), seed=None):
        """Random stalls: ready low on AR/AW/W, valid gaps on R/B. prob 0 removes them."""
        rng = random.Random(self.rng.random() if seed is None else seed)
        rd, wr = self.ram.read_if, self.ram.write_if
        chans = {"ar": rd.ar_channel, "r": rd.r_channel, "aw": wr.aw_channel,
                 "w": wr.w_channel, "b": wr.b_channel}
        for name, ch in chans.items():
            if prob and name in channels:
                ch.set_pause_generator(pause_pattern(random.Random(rng.random()), prob, max_run))
            else:
                ch.clear_pause_generator()

    # -------------------------------------------------------------- errors
    def add_error(self, side, lo, hi, resp=AxiResp.SLVERR, count=1):
        rule = ErrorRule(side, lo, hi, int(resp), count)
        self.rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules.clear()

    def _match(self, side, address, length):
        for rule in self.rules:
            if rule.side != side or rule.count == 0:
                continue
            if address < rule.hi and address + length > rule.lo:
                if rule.count > 0:
                    rule.count -= 1
                rule.hits += 1
                self.errors_given.append((side, address, rule.resp))
                return rule.resp
        return None

    async def _read(self, address, length):
        address %= self.size
        resp = self._match("r", address, length)
        if resp is not None:
            self._rresp = resp
        return bytes(self.mem[address:address + length])

    async def _write(self, address, data):
        address %= self.size
        resp = self._match("w", address, len(data))
        if resp is not None:
            if self._bresp is None or resp > self._bresp:
                self._bresp = resp
            return  # data of a refused write is dropped
        self.mem[address:address + len(data)] = data

    # -------------------------------------------------------------- software access
    def write(self, address, data):
        address %= self.size
        self.mem[address:address + len(data)] = data

    def read(self, address, length):
        address %= self.size
        return bytes(self.mem[address:address + length])
