"""Cycle-accurate monitor of the AXI4 manager port on core_clk.

Records every handshake with its core_clk cycle number: AR and AW bursts, R beats (with the
byte range each beat covers, from its burst, in order per ID), W beats (matched to their AW in
order, with strobes), B responses. Keeps the outstanding counts and the cycles where RVALID was
high with RREADY low. Used for the performance and latency figures, the address-extension
check and the end-of-test check that no transaction is left open; the highest number of read
and write bursts outstanding at once; the AXI4 burst rules (at most 16 beats, no 4 KB crossing)
per burst."""

from collections import defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge


@dataclass
class Burst:
    cycle: int
    id: int
    addr: int
    len: int  # beats - 1
    size: int
    beats_seen: int = 0


@dataclass
class Beat:
    cycle: int
    id: int
    lo: int  # byte address range [lo, hi) of the bus word
    hi: int
    last: int
    resp: int = 0
    strb: int = 0


class AxiMonitor:
    def __init__(self, dut, bus_bytes):
        self.dut = dut
        self.nb = bus_bytes
        self.cycle = 0
        s = {n: getattr(dut, f"m_axi_{n}") for n in (
            "arvalid", "arready", "arid", "araddr", "arlen", "arsize",
            "rvalid", "rready", "rid", "rresp", "rlast",
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize",
            "wvalid", "wready", "wstrb", "wlast",
            "bvalid", "bready", "bid", "bresp")}
        self.s = s
        self.clear()
        self._task = cocotb.start_soon(self._run())

    def clear(self):
        self.ar = []
        self.aw = []
        self.r = []
        self.w = []
        self.b = []
        self.rd_open = defaultdict(deque)  # id -> bursts with beats to come
        self.wr_open = deque()  # AW bursts waiting for W beats, in AW order
        self.w_early = deque()  # W beats seen before their AW
        self.b_open = defaultdict(int)  # id -> AWs without B
        self.rready_low = 0
        self.protocol_errors = []
        self.max_rd = 0  # most read bursts outstanding (AR handshake to last R) at once
        self.max_rd_ids = {}  # ARID -> bursts outstanding when max_rd was first reached
        self.max_wr = 0  # most write bursts outstanding (AW handshake to B) at once

    def outstanding(self):
        reads = sum(len(q) for q in self.rd_open.values())
        writes = sum(self.b_open.values())
        return reads, writes, len(self.wr_open) + len(self.w_early)

    async def _run(self):
        s = self.s
        clk = self.dut.core_clk
        rst_n = self.dut.core_rst_n
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            if not rst_n.value:
                self.rd_open.clear()
                self.wr_open.clear()
                self.w_early.clear()
                self.b_open.clear()
                continue
            c = self.cycle
            if s["arvalid"].value and s["arready"].value:
                bu = Burst(c, int(s["arid"].value), int(s["araddr"].value),
                           int(s["arlen"].value), int(s["arsize"].value))
                self.ar.append(bu)
                self.rd_open[bu.id].append(bu)
            if s["rvalid"].value:
                if not s["rready"].value:
                    self.rready_low += 1
                else:
                    self._r_beat(c)
            if s["awvalid"].value and s["awready"].value:
                bu = Burst(c, int(s["awid"].value), int(s["awaddr"].value),
                           int(s["awlen"].value), int(s["awsize"].value))
                self.aw.append(bu)
                self.wr_open.append(bu)
                self.b_open[bu.id] += 1
                while self.w_early and self.wr_open:
                    self._w_assign(self.w_early.popleft())
            if s["wvalid"].value and s["wready"].value:
                beat = Beat(c, -1, 0, 0, int(s["wlast"].value), strb=int(s["wstrb"].value))
                if self.wr_open:
                    self._w_assign(beat)
                else:
                    self.w_early.append(beat)
            if s["bvalid"].value and s["bready"].value:
                bid = int(s["bid"].value)
                self.b.append(Beat(c, bid, 0, 0, 1, resp=int(s["bresp"].value)))
                if self.b_open[bid] <= 0:
                    self.protocol_errors.append(f"cycle {c}: B for ID {bid} without AW")
                else:
                    self.b_open[bid] -= 1
            # Counted at the end of the cycle: a burst that ends in the cycle another starts
            # counts once.
            n_rd = sum(len(q) for q in self.rd_open.values())
            if n_rd > self.max_rd:
                self.max_rd = n_rd
                self.max_rd_ids = {i: len(q) for i, q in self.rd_open.items() if q}
            self.max_wr = max(self.max_wr, sum(self.b_open.values()))

    def _r_beat(self, c):
        s = self.s
        rid = int(s["rid"].value)
        q = self.rd_open.get(rid)
        last = int(s["rlast"].value)
        if not q:
            self.protocol_errors.append(f"cycle {c}: R for ID {rid} without AR")
            return
        bu = q[0]
        lo = (bu.addr // self.nb) * self.nb + bu.beats_seen * self.nb
        bu.beats_seen += 1
        self.r.append(Beat(c, rid, lo, lo + self.nb, last, resp=int(s["rresp"].value)))
        if bu.beats_seen == bu.len + 1:
            q.popleft()
            if not last:
                self.protocol_errors.append(f"cycle {c}: RLAST missing on ID {rid}")
        elif last:
            self.protocol_errors.append(f"cycle {c}: early RLAST on ID {rid}")
            q.popleft()

    def _w_assign(self, beat):
        bu = self.wr_open[0]
        lo = (bu.addr // self.nb) * self.nb + bu.beats_seen * self.nb
        bu.beats_seen += 1
        beat.id = bu.id
        beat.lo, beat.hi = lo, lo + self.nb
        self.w.append(beat)
        if bu.beats_seen == bu.len + 1:
            self.wr_open.popleft()
            if not beat.last:
                self.protocol_errors.append(f"cycle {beat.cycle}: WLAST missing")
        elif beat.last:
            self.protocol_errors.append(f"cycle {beat.cycle}: early WLAST")
            self.wr_open.popleft()

    # -------------------------------------------------------------- queries
    def b_cycle_of(self):
        """For each AW burst (in self.aw order), the cycle of its B response (the B responses
        of one ID come in AW order), or None while outstanding."""
        by_id = defaultdict(list)
        for b in self.b:
            by_id[b.id].append(b.cycle)
        seen = defaultdict(int)
        out = []
        for bu in self.aw:
            k = seen[bu.id]
            seen[bu.id] += 1
            out.append(by_id[bu.id][k] if k < len(by_id[bu.id]) else None)
        return out

    def read_latencies(self, ids=None, after=0):
        """For each AR burst (of the IDs given, None: all) whose AR handshake is at or after
        cycle `after` and whose first R beat has been seen: the cycles from its AR handshake to
        its first R handshake (the read latency that the test memory's set_read_latency sets).
        The R beats of one ID belong to its bursts in AR order."""
        bursts = defaultdict(list)  # id -> AR bursts in AR order
        for bu in self.ar:
            bursts[bu.id].append(bu)
        first_r = defaultdict(list)  # id -> first R cycle of each burst, in AR order
        taken = defaultdict(int)  # id -> beats of its current burst seen
        for beat in self.r:
            k = len(first_r[beat.id]) - (1 if taken[beat.id] else 0)
            if k >= len(bursts[beat.id]):
                continue
            if taken[beat.id] == 0:
                first_r[beat.id].append(beat.cycle)
            taken[beat.id] += 1
            if taken[beat.id] == bursts[beat.id][k].len + 1 or beat.last:
                taken[beat.id] = 0
        out = []
        for i, lst in bursts.items():
            if ids is not None and i not in ids:
                continue
            for bu, r in zip(lst, first_r[i]):
                if bu.cycle >= after:
                    out.append(r - bu.cycle)
        return out

    def burst_rule_errors(self, max_beats=16):
        """AR and AW bursts longer than max_beats or crossing a 4 KB boundary."""
        errs = []
        for kind, lst in (("AR", self.ar), ("AW", self.aw)):
            for bu in lst:
                first = (bu.addr // self.nb) * self.nb
                last = first + bu.len * self.nb
                if bu.len + 1 > max_beats or first >> 12 != last >> 12:
                    errs.append(f"{kind} ID {bu.id} cycle {bu.cycle}: 0x{bu.addr:x}, "
                                f"{bu.len + 1} beats")
        return errs

    def r_beat_with(self, addr, rid=None, after=0):
        """First R beat (of ID rid) covering byte addr, handshaken at or after cycle `after`."""
        for beat in self.r:
            if beat.cycle >= after and beat.lo <= addr < beat.hi and (rid is None or
                                                                      beat.id == rid):
                return beat
        return None

    def w_beat_with(self, addr, wid=None, after=0):
        """First W beat writing byte addr (its strobe set)."""
        for beat in self.w:
            if beat.cycle < after or not (beat.lo <= addr < beat.hi):
                continue
            if wid is not None and beat.id != wid:
                continue
            if beat.strb >> (addr - beat.lo) & 1:
                return beat
        return None
