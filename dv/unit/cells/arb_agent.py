"""Request/accept driver and grant monitor of the arbiter benches. Each cycle the test's
pattern functions give req (bit vector) and accept; the monitor records (cycle, req, accept,
grant) for the checks."""


class ArbAgent:
    def __init__(self, engine, n):
        self.engine = engine
        self.dut = engine.dut
        self.n = n
        self.req_fn = lambda cycle: 0
        self.accept_fn = lambda cycle: 1
        self.req = 0
        self.accept = 0
        self.log = []
        self.on_cycle = []
        self.on_reset = []
        self.dut.req.value = 0
        self.dut.accept.value = 0
        engine.add_agent(self)

    def drive(self, cycle):
        if self.engine.in_reset:
            self.req, self.accept = 0, 0
        else:
            self.req = self.req_fn(cycle) & ((1 << self.n) - 1)
            self.accept = 1 if self.accept_fn(cycle) else 0
        self.dut.req.value = self.req
        self.dut.accept.value = self.accept

    def sample(self, cycle):
        if self.engine.in_reset:
            for cb in self.on_reset:
                cb()
            return
        grant = int(self.dut.grant.value)
        rec = (cycle, self.req, self.accept, grant)
        self.log.append(rec)
        for cb in self.on_cycle:
            cb(*rec)
