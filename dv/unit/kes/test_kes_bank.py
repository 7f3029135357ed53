"""ers_kes_bank: the rotation of N_SOLVERS solvers at its rate limit, written from the
architecture ("Key-equation solver": strict rotation of dispatch and collect, so order holds
whatever each codeword's t; "32-symbol configuration": a t = 16 run of 32 cycles against B
beats a codeword) and the solver chapter (a solver holds one codeword; the bank's output
register holds one result).

The profile is the table's n-k = 2*T_MAX code of GF(2^8) (RS(255,223) at T_MAX = 16), every
codeword with t errors and no erasure, so that every solver run is the longest one (n-k
iterations).

1. Paced: one codeword every B cycles (B beats a codeword at P lanes), result always taken.
   Where B * N_SOLVERS >= n-k a codeword taken later than offered fails the test, and so do
   fewer than N_SOLVERS codewords in the bank at once with none of them shown at the output
   (every solver busy).
2. Initiation interval: the same codewords offered back to back (valid always high), result
   always taken. The bank's interval, cycles between input handshakes over the steady part of
   the run, is checked against ceil((n-k) / N_SOLVERS), which is at most B where the solvers
   keep up with the input (wide: 32 / 4 = 8 = B).
3. Output backpressure: the paced stream with out.ready held low for 120 cycles, then random.
   While it is low the bank must take at least N_SOLVERS codewords (every solver) and at most
   N_SOLVERS + 1 (the solvers and the output register): no result is lost or overtaken.
4. Mixed runs: long (t errors, e = 0) and short (e = n-k, overflow, skip tokens) codewords of
   every profile of the main table back to back with random stalls on both sides: results in
   input order, values as in every test (erasure locators passed with their codewords).
"""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import make_case, profile_sets


class BankMonitor:
    """Per cycle: codewords in the bank (input transfers minus output transfers) and whether
    out.valid is high; the maximum in flight with no result shown."""

    def __init__(self, engine):
        dut = engine.dut
        self.engine = engine
        self.h = [dut.in_valid, dut.in_ready, dut.out_valid, dut.out_ready]
        self.in_flight = 0
        self.max_hidden = 0  # most codewords in the bank in a cycle without out.valid
        self.max_any = 0
        engine.add_agent(self)

    def reset_stats(self):
        self.max_hidden = 0
        self.max_any = 0

    def drive(self, cycle):
        pass

    def sample(self, cycle):
        if self.engine.in_reset:
            self.in_flight = 0
            return
        iv, ir, ov, orr = (int(h.value) for h in self.h)
        if not ov:
            self.max_hidden = max(self.max_hidden, self.in_flight)
        self.max_any = max(self.max_any, self.in_flight)
        self.in_flight += (iv & ir) - (ov & orr)


@pyuvm.test()
class KesBankTest(KesBaseTest):
    in_stall = 0.0
    out_ready = 1.0
    count = 32

    async def body(self):
        self.mon = BankMonitor(self.engine)
        n_sol = self.params.n_solvers
        t2 = 2 * self.params.t_max
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        found = [pi for pi in self.prof.valid_indices()
                 if rows[pi].nk == t2 and rows[pi].m == 8 and rows[pi].punct == 0]
        if not found:
            self.engine.error(f"the main table holds no GF(2^8) profile with n-k = {t2}")
            return
        pi = found[0]
        prof = rows[pi]
        beats = prof.beats(self.params.p)
        keeps_up = beats * n_sol >= prof.nk
        await self.paced(prof, pi, beats, keeps_up)
        await self.interval(prof, pi, beats, keeps_up)
        await self.backpressure(prof, pi, beats)
        await self.mixed(rows)
        self.latencies.clear()

    def _long(self, prof):
        return make_case(prof, self.rng, prof.nk // 2, 0, check_decode=False)

    def _paced_gate(self, item):
        return self.engine.cycle >= item.get("_offer_at", 0)

    async def paced(self, prof, pi, beats, keeps_up):
        n_sol = self.params.n_solvers
        self.src.gate = self._paced_gate
        self.sink.ready_prob = 1.0
        self.mon.reset_stats()
        start = len(self.src.sent)
        first = self.engine.cycle + 2
        for c in range(self.count):
            self.send_case(self._long(prof), pi, desc="paced t errors",
                           offer_at=first + c * beats)
        await self.drain()
        delays = [cycle - item["_offer_at"] for cycle, item in self.src.sent[start:]]
        late = sum(1 for d in delays if d > 0)
        self.figure(f"kes N_SOLVERS={n_sol} {prof.name} t = {prof.nk // 2} errors, one codeword "
                    f"every B = {beats} cycles: {late} of {len(delays)} taken late (longest "
                    f"delay {max(delays)} cycles); at most {self.mon.max_hidden} codewords in "
                    f"the bank with no result shown")
        if keeps_up and late:
            self.engine.error(f"{prof.name}: {late} of {len(delays)} codewords offered every "
                              f"B = {beats} cycles were not taken at once")
        if keeps_up and self.mon.max_hidden < n_sol:
            self.engine.error(f"{prof.name} paced: at most {self.mon.max_hidden} codewords in the "
                              f"bank with no result shown; every one of the {n_sol} solvers "
                              f"should hold one")

    async def interval(self, prof, pi, beats, keeps_up):
        n_sol = self.params.n_solvers
        self.src.gate = None
        self.sink.ready_prob = 1.0
        n = 4 * n_sol + 16
        start = len(self.src.sent)
        for _ in range(n):
            self.send_case(self._long(prof), pi, desc="back to back t errors")
        await self.drain()
        cycles = [cycle for cycle, _ in self.src.sent[start:]]
        # Steady part: whole rotations from the (N_SOLVERS+1)-th handshake on (every solver
        # has then run once), so that each solver's own interval is counted equally.
        rounds = (len(cycles) - 1 - n_sol) // n_sol
        steady = cycles[n_sol:n_sol + rounds * n_sol + 1]
        ii = (steady[-1] - steady[0]) / (len(steady) - 1)
        bound = -(-prof.nk // n_sol)
        rate = prof.n * prof.m / 8 / ii
        self.figure(f"kes N_SOLVERS={n_sol} {prof.name} t = {prof.nk // 2} errors back to back: "
                    f"bank initiation interval {ii:.2f} cycles over {len(steady) - 1} intervals "
                    f"({rounds} rotations; single intervals "
                    f"{min(b - a for a, b in zip(steady, steady[1:]))}.."
                    f"{max(b - a for a, b in zip(steady, steady[1:]))}) "
                    f"(bound ceil(n-k / N_SOLVERS) = {bound}, B = {beats}), {rate:.1f} input "
                    f"B/cycle")
        if ii > bound:
            self.engine.error(f"{prof.name}: bank initiation interval {ii:.2f} cycles, more than "
                              f"ceil(n-k / N_SOLVERS) = {bound}")
        if keeps_up and ii > beats:
            self.engine.error(f"{prof.name}: bank initiation interval {ii:.2f} cycles, more than "
                              f"B = {beats}")

    async def backpressure(self, prof, pi, beats):
        n_sol = self.params.n_solvers
        self.src.gate = self._paced_gate
        stall_from = self.engine.cycle + 2
        stall_to = stall_from + 120
        self.sink.ready_fn = lambda cycle: (cycle < stall_from or cycle >= stall_to) and \
            self.rng.random() < 0.6
        self.mon.reset_stats()
        start = len(self.src.sent)
        for c in range(self.count):
            self.send_case(self._long(prof), pi, desc="paced, output stalled",
                           offer_at=stall_from + c * beats)
        # The last cycle of the stall: out.ready is low, so the count is the bank's content.
        await self.engine.wait_until(lambda: self.engine.cycle >= stall_to - 1, stall_to,
                                     "stall")
        held = self.mon.in_flight
        await self.drain()
        self.sink.ready_fn = None
        taken = sum(1 for cycle, _ in self.src.sent[start:] if cycle < stall_to)
        self.figure(f"kes N_SOLVERS={n_sol} {prof.name} out.ready low for 120 cycles: "
                    f"{taken} codewords taken, {held} in the bank at the end of the stall "
                    f"(N_SOLVERS = {n_sol}, one output register)")
        if not n_sol <= held <= n_sol + 1:
            self.engine.error(f"{prof.name}: {held} codewords in the bank after 120 cycles of "
                              f"out.ready low; expected N_SOLVERS ({n_sol}) to N_SOLVERS + 1")

    async def mixed(self, rows):
        self.src.gate = None
        self.src.stall = 0.2
        self.sink.ready_prob = 0.7
        idx = self.prof.valid_indices()
        for _ in range(6):
            for _ in range(4 * self.params.n_solvers):
                pi = self.rng.choice(idx)
                prof = rows[pi]
                roll = self.rng.random()
                if roll < 0.35:
                    self.send_case(make_case(prof, self.rng, (prof.nk - prof.punct) // 2, 0,
                                             check_decode=False), pi, desc="mixed, long")
                elif roll < 0.6:
                    self.send_case(make_case(prof, self.rng, 0, prof.nk - prof.punct,
                                             check_decode=False), pi, desc="mixed, e = n-k")
                elif roll < 0.7:
                    self.send_overflow(prof, pi, desc="mixed, overflow")
                elif roll < 0.8:
                    self.send_skip(prof, pi, desc="mixed, skip token")
                else:
                    self.send_case(self.random_case(prof), pi, desc="mixed, random")
            await self.drain()
        self.src.stall = 0.0
        self.sink.ready_prob = 1.0
