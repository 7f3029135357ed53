"""Valid/ready source agent of the unit benches.

Items are dicts of payload field values (ints), plus optional keys starting with "_" that the
bench keeps for itself. The source follows the handshake rule of the interfaces: once valid is
high it holds valid and the payload until ready is seen. Between items it inserts idle cycles
with probability `stall`; an optional gate(item) delays an item until the bench allows it.
While valid is low the payload carries random values, which the unit must ignore.
"""

from collections import deque


def width_of(handle):
    try:
        return len(handle)
    except TypeError:
        return 1


class VrSource:
    def __init__(self, engine, name, valid, ready, fields, stall=0.0, junk=True):
        dut = engine.dut
        self.engine = engine
        self.name = name
        self.h_valid = getattr(dut, valid)
        self.h_ready = getattr(dut, ready)
        self.fields = {f: getattr(dut, sig) for f, sig in fields.items()}
        self.widths = {f: width_of(h) for f, h in self.fields.items()}
        self.stall = stall
        self.junk = junk
        self.gate = None
        self.queue = deque()
        self.cur = None
        self.valid = 0
        self.sent = []  # (cycle, item)
        self.on_fire = []
        self.fire_cycles = []
        self.first_offer = None  # cycle in which the current item was first offered
        self._junked = False
        self.h_valid.value = 0
        engine.add_agent(self)

    def put(self, item):
        self.queue.append(item)

    def idle(self):
        return self.cur is None and not self.queue

    def flush(self):
        self.queue.clear()
        self.cur = None

    def drive(self, cycle):
        rng = self.engine.rng
        if self.engine.in_reset:
            self.cur = None
            self._set_idle(rng)
            return
        if self.cur is not None:
            return  # held until ready
        if self.queue and rng.random() >= self.stall and (
                self.gate is None or self.gate(self.queue[0])):
            self.cur = self.queue.popleft()
            for f, h in self.fields.items():
                h.value = self.cur[f]
            self.h_valid.value = 1
            self.valid = 1
            self.first_offer = cycle
        else:
            self._set_idle(rng)

    def _set_idle(self, rng):
        if self.valid or not self._junked:
            if self.junk:
                for f, h in self.fields.items():
                    h.value = rng.getrandbits(self.widths[f])
            self._junked = True
        if self.valid:
            self.h_valid.value = 0
            self.valid = 0

    def sample(self, cycle):
        if self.valid and self.cur is not None and int(self.h_ready.value):
            item = self.cur
            self.cur = None
            self.sent.append((cycle, item))
            for cb in self.on_fire:
                cb(cycle, item)
            # Next cycle's drive() may present the next item or go idle.
