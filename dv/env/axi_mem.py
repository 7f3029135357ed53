"""Memory of the engine's AXI4 manager port: cocotbext-axi AxiRam over one byte array, with
random stalls on every channel (AR/AW/W ready, R/B valid gaps that make random read and write
latency and backpressure) and SLVERR/DECERR responses injected on chosen bursts: by address
range, by AXI ID (the read stream or write channel) and burst number, on chosen beats of a read
burst, or at random with a seed. Every error given is logged, so that a test can tell which job
and stream it hit. A fixed read latency (set_read_latency) replaces AxiRam's read process with a
pipelined one: every read burst answers a set number of cycles after its AR, many bursts in
flight at once; a fixed write response latency (set_write_latency) answers every write burst a
set number of cycles after its WLAST, without holding the bursts behind it."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.constants import AxiResp


@dataclass
class ErrorRule:
    """Bursts that answer an error response. A burst matches when its ID is in `ids` (None: any
    ID) and its bytes overlap [lo, hi); the first `skip` matching bursts pass, the next `count`
    get `resp` (-1: every matching burst from then on). On the read side `beats` chooses the
    beats of a matching burst that carry the error (the others answer OKAY): "range" the beats
    whose bus word overlaps [lo, hi), "all", "first", "last", or a beat index. A write burst
    gets one BRESP and its data are dropped."""
    side: str  # "r" or "w"
    lo: int = 0
    hi: int = 1 << 64
    resp: int = int(AxiResp.SLVERR)
    count: int = 1
    ids: tuple = None
    beats: object = "range"
    skip: int = 0
    hits: int = 0


@dataclass
class RandomErrors:
    """Each burst of the side whose ID is in `ids` and whose bytes overlap [lo, hi) gets an
    error with probability `prob`, SLVERR or DECERR at random; on a read burst one random beat
    carries it."""
    side: str
    prob: float
    rng: random.Random
    ids: tuple = None
    lo: int = 0
    hi: int = 1 << 64


@dataclass
class ErrorGiven:
    """One error response given: side, AXI ID, burst start address and ARLEN/AWLEN, the beat
    (reads; -1 for writes), the bus-word address of that beat (reads) or of the burst's first
    beat (writes), the response."""
    side: str
    id: int
    addr: int
    len: int
    beat: int
    word: int
    resp: int


def periodic_pattern(free, stalled):
    """Infinite pause generator: `free` cycles without a pause, then `stalled` cycles paused,
    repeated."""
    while True:
        for _ in range(free):
            yield False
        for _ in range(stalled):
            yield True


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
        self.nb = len(dut.m_axi_wdata) // 8
        self._rst_n = dut.core_rst_n
        self.rules = []
        self.random_rules = []
        self.errors_given = []  # ErrorGiven, in the order given
        self.read_latency = None  # set_read_latency's cycles; None: AxiRam's read process
        self.write_latency = None  # set_write_latency's cycles; None: AxiRam's B at once
        self._b_due = deque()  # (due falling edge, B) of set_write_latency, in WLAST order
        self._b_now = 0  # falling edges counted by the B process of set_write_latency
        self._b_cr = None
        self._rd = None  # read burst being served: [id, addr, len, beat, {beat: resp}]
        self._wr = None  # write burst being served: [id, addr, len, resp or None]
        rd, wr = self.ram.read_if, self.ram.write_if
        rd._read = self._read
        wr._write = self._write
        ar_recv = rd.ar_channel.recv
        aw_recv = wr.aw_channel.recv
        r_send = rd.r_channel.send
        b_send = wr.b_channel.send

        # AxiRam serves one read burst and one write burst at a time, each to its end: the
        # burst taken by recv is the one whose beats and response are sent next.
        async def ar_recv_err():
            ar = await ar_recv()
            self._rd = self._read_burst(int(ar.arid), int(ar.araddr), int(ar.arlen))
            return ar

        async def aw_recv_err():
            aw = await aw_recv()
            self._wr = self._write_burst(int(aw.awid), int(aw.awaddr), int(aw.awlen))
            return aw

        async def r_send_err(r):
            cur = self._rd
            if cur is not None:
                resp = cur[4].get(cur[3])
                if resp is not None:
                    r.rresp = resp
                    self.errors_given.append(ErrorGiven(
                        "r", cur[0], cur[1], cur[2], cur[3],
                        self._word(cur[1]) + cur[3] * self.nb, resp))
                cur[3] += 1
            await r_send(r)

        async def b_send_err(b):
            cur = self._wr
            if cur is not None and cur[3] is not None:
                b.bresp = cur[3]
                self.errors_given.append(ErrorGiven("w", cur[0], cur[1], cur[2], -1,
                                                    self._word(cur[1]), cur[3]))
            self._wr = None
            if self.write_latency is None:
                await b_send(b)
            else:
                # Called in the cycle of the burst's WLAST handshake (edge now + 1).
                self._b_due.append((self._b_now + self.write_latency - 1, b))

        rd.ar_channel.recv = ar_recv_err
        wr.aw_channel.recv = aw_recv_err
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
                # Removing a generator leaves the channel's pause at its last value.
                ch.clear_pause_generator()
                ch.pause = False

    def set_periodic_stall(self, channel, free, stalled):
        """A fixed stall pattern on one channel ("ar", "r", "aw", "w" or "b"): `free` cycles
        without a stall, then `stalled` cycles stalled (ready low on AR/AW/W, no valid on R/B),
        repeated from now on; set_stalls replaces it."""
        rd, wr = self.ram.read_if, self.ram.write_if
        chans = {"ar": rd.ar_channel, "r": rd.r_channel, "aw": wr.aw_channel,
                 "w": wr.w_channel, "b": wr.b_channel}
        chans[channel].set_pause_generator(periodic_pattern(free, stalled))

    def set_read_queue(self, depth):
        """How many AR requests the memory accepts ahead of the burst it is serving (AxiRam
        takes two by default, which caps the reads outstanding at about three)."""
        self.ram.read_if.ar_channel.queue_occupancy_limit = depth

    # -------------------------------------------------------------- read latency
    def set_read_latency(self, cycles):
        """Fixed memory read latency of `cycles` core_clk cycles (at least 2), or None for
        AxiRam's own read process (one burst at a time, two ARs queued unless set_read_queue
        raises it).

        The number is counted from the core_clk edge of a burst's AR handshake to the edge of
        its first R handshake: a burst whose AR handshake is at edge a drives its first R beat
        from edge a + cycles - 1 at the earliest, so that beat's handshake is at edge
        a + cycles when RREADY is high, no R stall holds it and no earlier burst still has
        beats to send; later otherwise; never earlier. Cycle numbers are those of the AXI
        monitor (its read_latencies() gives the measured figure).

        Bursts are pipelined: the memory takes every AR at once (ARREADY drops only for AR
        stalls), so it never limits the reads outstanding, and each burst's latency runs from
        its own AR. Bursts answer in AR order, whatever their IDs, one after another; once a
        burst is due its beats follow back to back (as fast as RREADY and the R stalls allow),
        and the next burst's first beat follows the previous burst's last beat at once when it
        is due. Error injection (add_error, add_random_errors) and R stalls (set_stalls) work
        as with AxiRam's process; an error rule sees bursts in AR order. Full-width INCR bursts
        only (the engine issues no other)."""
        rd = self.ram.read_if
        if cycles is not None and int(cycles) < 2:
            raise ValueError("the fixed read latency is at least 2 cycles")
        self.read_latency = None if cycles is None else int(cycles)
        if rd._process_read_cr is not None:
            rd._process_read_cr.kill()
            rd._process_read_cr = None
        if cycles is None:
            # Back to AxiRam's process (the read interface's reset handler restarts it).
            if "_process_read" in vars(rd):
                del rd._process_read
        else:
            # An instance attribute: the read interface's reset handler restarts this one.
            rd._process_read = self._process_read_fixed
        rd._process_read_cr = cocotb.start_soon(rd._process_read())

    # -------------------------------------------------------------- write response latency
    def set_write_latency(self, cycles):
        """Fixed write response latency of `cycles` core_clk cycles (at least 2), or None for
        AxiRam's own (the B response queued as soon as the burst's last beat is taken, its
        handshake one or two cycles after WLAST's).

        The number is counted from the core_clk edge of a burst's WLAST handshake to the edge
        of its B handshake: the B response is valid from edge a + cycles - 1, so its handshake
        is at edge a + cycles when BREADY is high and no B stall or earlier response holds it;
        later otherwise; never earlier. The responses are pipelined: the memory takes the next
        burst's AW and W beats while earlier responses wait, and the responses leave in WLAST
        order. Error injection and B stalls (set_stalls) work as without it."""
        if cycles is not None and int(cycles) < 2:
            raise ValueError("the fixed write response latency is at least 2 cycles")
        self.write_latency = None if cycles is None else int(cycles)
        if self.write_latency is not None and self._b_cr is None:
            self._b_cr = cocotb.start_soon(self._process_b_fixed())

    async def _process_b_fixed(self):
        """The B process of set_write_latency, at the falling edge of core_clk (numbered as
        the rising edge before it): a response due at falling edge f is driven from rising edge
        f + 1. Responses still waiting are dropped while the reset is asserted, as AxiRam drops
        its channels' contents."""
        wr = self.ram.write_if
        b_ch = wr.b_channel
        edge = FallingEdge(wr.clock)
        while True:
            await edge
            self._b_now += 1
            if not self._rst_n.value:
                self._b_due.clear()
                continue
            while self._b_due and self._b_due[0][0] <= self._b_now and not b_ch.full():
                b_ch.send_nowait(self._b_due.popleft()[1])
            if self.write_latency is None and not self._b_due:
                self._b_cr = None
                return

    async def _process_read_fixed(self):
        """The read process of set_read_latency. It runs at the falling edge of core_clk: an
        AR taken at a rising edge is in the AR queue at the next falling edge (numbered the
        same as that rising edge), and an R beat put into the R channel at a falling edge is
        driven from the next rising edge on, whichever order the channel's own process runs
        in. A beat is put at falling edge a + cycles - 2 or later, so it is valid from edge
        a + cycles - 1 and its handshake is at edge a + cycles at the earliest."""
        rd = self.ram.read_if
        lanes = rd.byte_lanes
        r_ch = rd.r_channel
        edge = FallingEdge(rd.clock)
        pending = deque()  # [due edge, rid, bus-word address of the next beat, beats left,
        #                     beat index, {beat: resp}, burst address, arlen], in AR order
        now = 0
        while True:
            await edge
            now += 1
            while not rd.ar_channel.empty():
                ar = rd.ar_channel.recv_nowait()
                rid, addr, alen = int(ar.arid), int(ar.araddr), int(ar.arlen)
                if 1 << int(ar.arsize) != lanes or int(ar.arburst) != 1:
                    raise AssertionError(f"read burst ID {rid} at 0x{addr:x}: ARSIZE "
                                         f"{int(ar.arsize)}, ARBURST {int(ar.arburst)}; the "
                                         f"fixed read latency serves full-width INCR bursts")
                errs = self._read_burst(rid, addr, alen)[4]
                pending.append([now + self.read_latency - 2, rid, addr // lanes * lanes,
                                alen + 1, 0, errs, addr, alen])
            # The R channel holds two beats: refilled every cycle, it never runs dry while a
            # due burst has beats left.
            while pending and pending[0][0] <= now and not r_ch.full():
                cur = pending[0]
                r = r_ch._transaction_obj()
                r.rid = cur[1]
                r.rlast = cur[3] == 1
                r.rresp = AxiResp.OKAY
                resp = cur[5].get(cur[4])
                if resp is not None:
                    r.rresp = resp
                    self.errors_given.append(ErrorGiven("r", cur[1], cur[6], cur[7], cur[4],
                                                        self._word(cur[6]) + cur[4] * self.nb,
                                                        resp))
                data = await self._read(cur[2], lanes)
                r.rdata = int.from_bytes(data, "little")
                r_ch.send_nowait(r)
                cur[2] += lanes
                cur[3] -= 1
                cur[4] += 1
                if cur[3] == 0:
                    pending.popleft()

    # -------------------------------------------------------------- errors
    def add_error(self, side, lo=0, hi=1 << 64, resp=AxiResp.SLVERR, count=1, ids=None,
                  beats="range", skip=0):
        """Schedule an error response (see ErrorRule); returns the rule (its `hits` count the
        bursts that got it)."""
        if side not in ("r", "w"):
            raise ValueError("side is 'r' or 'w'")
        if ids is not None and not isinstance(ids, (tuple, list, set)):
            ids = (ids,)
        rule = ErrorRule(side, lo, hi, int(resp), count, tuple(ids) if ids else None, beats,
                         skip)
        self.rules.append(rule)
        return rule

    def add_random_errors(self, side, prob, seed, ids=None, lo=0, hi=1 << 64):
        """Random SLVERR/DECERR on random bursts (see RandomErrors), reproducible from seed."""
        if ids is not None and not isinstance(ids, (tuple, list, set)):
            ids = (ids,)
        rule = RandomErrors(side, prob, random.Random(seed), tuple(ids) if ids else None, lo,
                            hi)
        self.random_rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules.clear()
        self.random_rules.clear()

    def errors(self, side=None, ids=None, lo=0, hi=1 << 64):
        """Errors given, filtered by side, ID and the bus word they hit."""
        return [e for e in self.errors_given
                if (side is None or e.side == side) and (ids is None or e.id in ids)
                and lo <= e.word + self.nb - 1 and e.word < hi]

    def _word(self, addr):
        return (addr % self.size) // self.nb * self.nb

    def _rule_hit(self, side, bid, lo, hi):
        """The first rule that gives this burst an error (counting its hits), or None."""
        for rule in self.rules:
            if rule.side != side or rule.count == 0:
                continue
            if rule.ids is not None and bid not in rule.ids:
                continue
            if not (lo < rule.hi and hi > rule.lo):
                continue
            if rule.skip > 0:
                rule.skip -= 1
                continue
            if rule.count > 0:
                rule.count -= 1
            rule.hits += 1
            return rule
        return None

    def _random_hit(self, side, bid, lo, hi):
        for rr in self.random_rules:
            if rr.side != side or (rr.ids is not None and bid not in rr.ids):
                continue
            if lo < rr.hi and hi > rr.lo and rr.rng.random() < rr.prob:
                return rr
        return None

    def _read_burst(self, bid, addr, alen):
        lo = self._word(addr)
        hi = lo + (alen + 1) * self.nb
        errs = {}
        rule = self._rule_hit("r", bid, lo, hi)
        if rule is not None:
            if rule.beats == "all":
                sel = range(alen + 1)
            elif rule.beats == "first":
                sel = [0]
            elif rule.beats == "last":
                sel = [alen]
            elif rule.beats == "range":
                sel = [b for b in range(alen + 1)
                       if lo + b * self.nb < rule.hi and lo + (b + 1) * self.nb > rule.lo]
            else:
                sel = [min(int(rule.beats), alen)]
            for b in sel:
                errs[b] = rule.resp
        else:
            rr = self._random_hit("r", bid, lo, hi)
            if rr is not None:
                errs[rr.rng.randint(0, alen)] = rr.rng.choice((int(AxiResp.SLVERR),
                                                               int(AxiResp.DECERR)))
        return [bid, addr, alen, 0, errs]

    def _write_burst(self, bid, addr, alen):
        lo = self._word(addr)
        hi = lo + (alen + 1) * self.nb
        rule = self._rule_hit("w", bid, lo, hi)
        resp = rule.resp if rule is not None else None
        if resp is None:
            rr = self._random_hit("w", bid, lo, hi)
            if rr is not None:
                resp = rr.rng.choice((int(AxiResp.SLVERR), int(AxiResp.DECERR)))
        return [bid, addr, alen, resp]

    async def _read(self, address, length):
        address %= self.size
        return bytes(self.mem[address:address + length])

    async def _write(self, address, data):
        if self._wr is not None and self._wr[3] is not None:
            return  # data of a refused write burst are dropped
        address %= self.size
        self.mem[address:address + len(data)] = data

    # -------------------------------------------------------------- software access
    def write(self, address, data):
        address %= self.size
        self.mem[address:address + len(data)] = data

    def read(self, address, length):
        address %= self.size
        return bytes(self.mem[address:address + length])
