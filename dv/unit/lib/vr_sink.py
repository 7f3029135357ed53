"""Valid/ready sink agent of the unit benches.

Drives ready high with probability ready_prob each cycle (1.0: always ready) and records every
transfer as a dict of the payload fields plus "_cycle" (transfer cycle) and "_first_valid"
(first cycle the transfer's valid was seen, for latency figures).
"""


class VrSink:
    def __init__(self, engine, name, valid, ready, fields, ready_prob=1.0):
        dut = engine.dut
        self.engine = engine
        self.name = name
        self.h_valid = getattr(dut, valid)
        self.h_ready = getattr(dut, ready)
        self.fields = {f: getattr(dut, sig) for f, sig in fields.items()}
        self.ready_prob = ready_prob
        self.ready_fn = None  # optional ready_fn(cycle) -> 0/1, overrides ready_prob
        self.ready = 0
        self.received = []
        self.on_recv = []
        self.first_valid = None
        self.h_ready.value = 0
        engine.add_agent(self)

    def drive(self, cycle):
        if self.ready_fn is not None:
            rdy = 1 if self.ready_fn(cycle) else 0
        else:
            rdy = 1 if self.engine.rng.random() < self.ready_prob else 0
        if rdy != self.ready:
            self.h_ready.value = rdy
            self.ready = rdy

    def sample(self, cycle):
        if self.engine.in_reset:
            self.first_valid = None
            return
        if not int(self.h_valid.value):
            return
        if self.first_valid is None:
            self.first_valid = cycle
        if self.ready:
            item = {f: int(h.value) for f, h in self.fields.items()}
            item["_cycle"] = cycle
            item["_first_valid"] = self.first_valid
            self.first_valid = None
            self.received.append(item)
            for cb in self.on_recv:
                cb(item)
