"""ers_kes_bank: skip tokens of the rebuild path (ers_kes_if, ers_loc_if; the architecture's
"Rebuild path": the rebuild unit passes a skip token for a codeword it decided, which the bank
passes through like an erasure overflow, with no solver iterations, in stream order).

Phase 1: skip tokens (alone and in runs of up to three) interleaved with random codewords of
every table's profiles (decodable, beyond capacity, erasure overflow), random valid/ready
stalls on both sides: every result in input order with its context; skip = 1 exactly on the
results of skip tokens, whose other fields the interfaces leave undefined (a skip token's
payload is random and must not matter); every other result checked as in every test.

Phase 2: isolated skip tokens with no stalls and the result always taken: the latency from
the input handshake to the result valid must not exceed the overflow codeword's figure of the
solver chapter's latency table (2 cycles).

Phase 3: the sustained rate of the architecture (every stage takes one codeword per B cycles,
B the profile's beats) for a stream in which rebuilt codewords are skip tokens: per shipped
profile (table rows 0 and 1), batches of codewords offered one every B cycles, each a skip
token with probability 0.4, otherwise a codeword with t errors, with e = n-k, random errata
or the solver's worst case (e = 1, the BM length reaching n-k-e): a codeword or token not
taken in the cycle it is offered fails the test. Then, as a figure, a run of skip tokens
offered back to back."""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import case_from_modified, make_case, profile_sets

SHIPPED_ROWS = (0, 1)
# Solver chapter, "Pipeline and latency": overflow (e > N) 2 cycles.
OVERFLOW_LATENCY = 2


@pyuvm.test()
class KesSkipTest(KesBaseTest):
    async def body(self):
        self.skip_in = {}  # ctx of a skip token -> its input handshake cycle
        self.skip_lat = []  # input handshake to result valid, isolated skip tokens
        self.measure_skip = False
        self.src.on_fire.append(self._skip_fire)
        self.sink.on_recv.append(self._skip_out)
        await self.interleaved()
        await self.isolated()
        await self.paced()

    def _skip_fire(self, cycle, item):
        if item["skip"]:
            self.skip_in[item["ctx"]] = cycle

    def _skip_out(self, item):
        start = self.skip_in.pop(item["ctx"], None)
        if start is not None and self.measure_skip:
            self.skip_lat.append(item["_first_valid"] - start)

    async def interleaved(self):
        rng = self.rng
        count = 90 if self.params.p == 16 else 60
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = rng.choice(idx)
                prof = rows[pi]
                roll = rng.random()
                if roll < 0.35:
                    for _ in range(rng.choice((1, 1, 2, 3))):
                        pj = rng.choice(idx)
                        self.send_skip(rows[pj], pj, desc=f"skip token, table {set_name}")
                elif roll < 0.42:
                    self.send_overflow(prof, pi)
                else:
                    self.send_case(self.random_case(prof, beyond=roll > 0.88), pi,
                                   desc=f"table {set_name}")
            await self.drain()
        self.figure(f"kes N_SOLVERS={self.params.n_solvers} skip tokens interleaved: "
                    f"{self.sent_kinds['skip']} skip tokens among {self.sb.matched} results "
                    f"matched in order")

    async def isolated(self):
        self.src.stall = 0.0
        self.sink.ready_prob = 1.0
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        self.measure_skip = True
        for pi in self.prof.valid_indices():
            for _ in range(3):
                self.send_skip(rows[pi], pi, desc="isolated skip token")
                await self.drain()
        self.measure_skip = False
        if not self.skip_lat:
            self.engine.error("no skip token latency measured")
            return
        over = [lat for lat in self.skip_lat if lat > OVERFLOW_LATENCY]
        self.figure(f"kes N_SOLVERS={self.params.n_solvers} isolated skip tokens: input -> "
                    f"result valid {min(self.skip_lat)}..{max(self.skip_lat)} cycles over "
                    f"{len(self.skip_lat)} tokens (overflow figure {OVERFLOW_LATENCY})")
        if over:
            self.engine.error(f"{len(over)} skip tokens slower than an overflow codeword "
                              f"({max(over)} cycles, table {OVERFLOW_LATENCY})")

    def _paced(self, item):
        return self.engine.cycle >= item.get("_offer_at", 0)

    def _worst(self, prof):
        """e = max(1, p) erasures, modified syndromes zero from T_e to T_(n-k-2): the
        Berlekamp-Massey length of the error part reaches n-k-e in the last iteration."""
        gf = prof.gf
        e = max(1, prof.punct)
        era = list(range(prof.punct)) + self.rng.sample(range(prof.punct, prof.n),
                                                         e - prof.punct)
        tsyn = [gf.rand_nonzero(self.rng) for _ in range(e)] + [0] * (prof.nk - e)
        tsyn[prof.nk - 1] = gf.rand_nonzero(self.rng)
        return case_from_modified(prof, tsyn, era)

    def _normal(self, prof):
        rng = self.rng
        kind = rng.randrange(4)
        if kind == 0:
            return make_case(prof, rng, (prof.nk - prof.punct) // 2, 0, check_decode=False)
        if kind == 1:
            return make_case(prof, rng, 0, prof.nk - prof.punct, check_decode=False)
        if kind == 2:
            e = rng.randrange(prof.punct, prof.nk + 1)
            return make_case(prof, rng, rng.randrange(0, (prof.nk - e) // 2 + 1),
                             e - prof.punct, check_decode=False)
        return self._worst(prof)

    async def paced(self):
        self.src.stall = 0.0
        self.sink.ready_prob = 1.0
        self.src.gate = self._paced
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        for pi in SHIPPED_ROWS:
            if pi not in self.prof.valid_indices():
                self.engine.error(f"table row {pi} holds no valid profile")
                continue
            prof = rows[pi]
            beats = prof.beats(self.params.p)
            for batch in range(4):
                start = len(self.src.sent)
                first = self.engine.cycle + 2
                skips = 0
                for c in range(16):
                    if self.rng.random() < 0.4:
                        self.send_skip(prof, pi, offer_at=first + c * beats)
                        skips += 1
                    else:
                        self.send_case(self._normal(prof), pi, offer_at=first + c * beats)
                await self.drain()
                delays = [cycle - item["_offer_at"] for cycle, item in self.src.sent[start:]]
                late = sum(1 for d in delays if d > 0)
                self.figure(f"kes N_SOLVERS={self.params.n_solvers} {prof.name} batch {batch}, "
                            f"{skips} skip tokens among {len(delays)}, one every B = {beats} "
                            f"cycles: {late} taken late, longest delay {max(delays)} cycles")
                if late:
                    self.engine.error(f"{prof.name}: {late} of {len(delays)} codewords and skip "
                                      f"tokens offered every B = {beats} cycles were not taken "
                                      f"at once (longest delay {max(delays)} cycles)")
        # A run of skip tokens back to back (figure).
        self.src.gate = None
        prof = rows[SHIPPED_ROWS[0]]
        start = len(self.src.sent)
        for _ in range(16):
            self.send_skip(prof, SHIPPED_ROWS[0], desc="skip token back to back")
        await self.drain()
        cycles = [cycle for cycle, _ in self.src.sent[start:]]
        self.figure(f"kes N_SOLVERS={self.params.n_solvers} 16 skip tokens back to back: taken "
                    f"over {cycles[-1] - cycles[0] + 1} cycles")
        self.latencies.clear()
