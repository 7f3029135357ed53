"""Out-of-order read responses for the test memory: replaces the in-order read process of the
cocotbext-axi AxiRam (which serves one burst after another in AR order) with one that keeps the
bursts of each ARID in order, as AXI4 requires, but returns the bursts of different IDs in a
random order and interleaves their beats: every burst waits a random latency from its AR, and
each R beat comes from a burst chosen at random among the IDs whose oldest burst is due (with a
chance of staying on the current one). The memory's data, error injection and R stalls are
kept: beats are read through the memory's read hook and sent through its R channel."""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi.constants import AxiResp


@dataclass
class _Burst:
    rid: int
    addr: int  # bus-word address of the next beat
    beats: int  # beats left
    due: int  # first cycle a beat may be sent


class ReorderReads:
    def __init__(self, mem, clk, core_ps, seed, max_latency=24, stay=0.5):
        """mem: the ErsMemory; clk: core_clk; latency of each burst 0..max_latency cycles;
        stay: probability that the next beat continues the current burst."""
        self.rd = mem.ram.read_if
        self.clk = clk
        self.core_ps = core_ps
        self.rng = random.Random(seed)
        self.max_latency = max_latency
        self.stay = stay
        self.reordered = 0  # bursts that returned before an older burst of another ID
        rd = self.rd
        if rd._process_read_cr is not None:
            rd._process_read_cr.kill()
        # An instance attribute: the read interface's reset handler restarts this one.
        rd._process_read = self._process_read
        rd._process_read_cr = cocotb.start_soon(self._process_read())

    def _now(self):
        return int(get_sim_time("ps")) // self.core_ps

    async def _process_read(self):
        rd = self.rd
        lanes = rd.byte_lanes
        queues = {}  # rid -> deque of _Burst
        arrival = []  # bursts in AR order, to count reordering
        cur = None
        while True:
            while not rd.ar_channel.empty():
                ar = rd.ar_channel.recv_nowait()
                rid = int(ar.arid)
                addr = int(ar.araddr) // lanes * lanes
                b = _Burst(rid, addr, int(ar.arlen) + 1,
                           self._now() + self.rng.randint(0, self.max_latency))
                queues.setdefault(rid, deque()).append(b)
                arrival.append(b)
            now = self._now()
            due = [q[0] for q in queues.values() if q and q[0].due <= now]
            if cur is None or cur.beats == 0 or cur not in due or self.rng.random() >= self.stay:
                cur = self.rng.choice(due) if due else None
            if cur is None:
                await RisingEdge(self.clk)
                continue
            r = rd.r_channel._transaction_obj()
            r.rid = cur.rid
            r.rlast = cur.beats == 1
            r.rresp = AxiResp.OKAY
            data = await rd._read(cur.addr, lanes)
            r.rdata = int.from_bytes(data, "little")
            if cur.beats == 1:
                if arrival and arrival[0] is not cur:
                    self.reordered += 1
                arrival.remove(cur)
                queues[cur.rid].popleft()
            cur.beats -= 1
            cur.addr += lanes
            await rd.r_channel.send(r)
            await RisingEdge(self.clk)
