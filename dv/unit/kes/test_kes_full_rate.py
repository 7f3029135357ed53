"""ers_kes_bank: timing with no stalls and the result always taken.

Isolated codewords (the bank empty before each) give the latency from the input handshake to
the result (figure, against n-k-e+2 and the solver chapter's table). Then, per profile of the
main table, codewords offered at the pace of the syndrome stage, one every B cycles (B beats
per codeword), in batches of t errors, e = n-k, random errata, and the solver's worst case
(e = 1 and modified syndromes zero but the last, so that the Berlekamp-Massey length reaches
n-k-e: a degree failure). The architecture's sustained rate has every stage take one
codeword per B cycles with no bubble; for the shipped profiles of the configuration (table
rows 0 and 1), and for a profile with n-k = 2*T_MAX where B * N_SOLVERS >= n-k, a codeword not
taken in the cycle it is offered fails the test. For the other
profiles, where the solvers may set the pace, the delays are figures. Values are checked as
in every test."""

import pyuvm

from kes_base_test import KesBaseTest
from model.rs_model import case_from_modified, make_case, profile_sets

# Table rows holding the configuration's shipped profiles (RS(255,239) and RS(528,514) in the
# enterprise set, RS(255,247) and RS(528,520) in boot).
SHIPPED_ROWS = (0, 1)


@pyuvm.test()
class KesFullRateTest(KesBaseTest):
    in_stall = 0.0
    out_ready = 1.0
    batch = 12

    async def body(self):
        rng = self.rng
        self.shipped_lat = []
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        self.src.gate = self._paced
        for pi in self.prof.valid_indices():
            prof = rows[pi]
            if pi in SHIPPED_ROWS:
                es = range(prof.punct, prof.nk + 1)
            else:
                es = sorted({prof.punct, (prof.punct + prof.nk) // 2, prof.nk})
            for e in es:
                for v in sorted({0, (prof.nk - e) // 2}):
                    self.send_case(make_case(prof, rng, v, e - prof.punct, check_decode=False),
                                   pi)
                    await self.drain()
                    if pi in SHIPPED_ROWS:
                        self.shipped_lat.append(self.latencies[-1])
        self.report_latency("isolated codewords")
        saved = self.latencies
        self.latencies = self.shipped_lat
        self.report_latency_per_e(f"{rows[SHIPPED_ROWS[0]].name} and {rows[SHIPPED_ROWS[1]].name} "
                                  f"isolated")
        self.latencies = saved
        self.latencies.clear()
        for pi in self.prof.valid_indices():
            prof = rows[pi]
            beats = prof.beats(self.params.p)
            for label, make in (
                    ("t errors", lambda: self._case(prof, prof.punct, (prof.nk - prof.punct) // 2)),
                    ("e = n-k", lambda: self._case(prof, prof.nk, 0)),
                    ("random", lambda: self._case(prof, *self._rand_ev(prof))),
                    ("worst case", lambda: self._worst(prof))):
                start = len(self.src.sent)
                first = self.engine.cycle + 2
                for c in range(self.batch):
                    self.send_case(make(), pi, offer_at=first + c * beats)
                await self.drain()
                delays = [cycle - item["_offer_at"] for cycle, item in self.src.sent[start:]]
                late = sum(1 for d in delays if d > 0)
                # The shipped profiles, and any profile at n-k = 2*T_MAX whose pace B leaves the
                # solvers n-k cycles each (the specification: one codeword per B cycles at
                # n-k = 2*T_MAX for every e).
                shipped = pi in SHIPPED_ROWS or (
                    prof.nk == 2 * self.params.t_max
                    and beats * self.params.n_solvers >= prof.nk)
                self.figure(f"kes N_SOLVERS={self.params.n_solvers} {prof.name} {label}, one "
                            f"codeword every B = {beats} cycles: {late} of {len(delays)} taken "
                            f"late, longest delay {max(delays)} cycles"
                            + ("" if shipped else " (not a shipped profile: figure only)"))
                if shipped and late:
                    self.engine.error(f"full rate, {prof.name} {label}: {late} of "
                                      f"{len(delays)} codewords offered every B = {beats} "
                                      f"cycles were not taken at once (longest delay "
                                      f"{max(delays)} cycles)")
        self.latencies.clear()

    def _paced(self, item):
        return self.engine.cycle >= item.get("_offer_at", 0)

    def _case(self, prof, e, v):
        return make_case(prof, self.rng, v, e - prof.punct, check_decode=False)

    def _rand_ev(self, prof):
        e = self.rng.randrange(prof.punct, prof.nk + 1)
        return e, self.rng.randrange(0, (prof.nk - e) // 2 + 1)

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
