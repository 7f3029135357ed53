"""ers_csee: skip tokens of the rebuild path (ers_loc_if skip; the architecture's "Rebuild
path": the Chien search uses a skip token only to drop the codeword's erasure flags, in stream
order, with no output).

Phase 1: skip tokens (alone and in runs of up to three, of any profile of the table, so of
other lengths B than their neighbours) interleaved with random solver results of every
table's profiles (decodable codewords, words past the radius, random roots, degree failures,
erasure overflows), random valid/ready stalls on all interfaces. Each skip token's flag beats
go out in stream order like any codeword's, flagging the punctured positions and a random set
of others, often all positions; its result carries a random payload. No errata row and no
decision may come for a skip token; every other codeword's rows and decision are checked as
in every test, and its decision is formed from its own flags (a decodable codeword's errors
after a skip token that flagged every position would not count as roots if the unit took
the token's flags). Every batch ends with codewords that have output.

Phase 2: timing with no stalls and both outputs ready, the flags of a skip token and of the
codeword after it stored before the token is offered, the unit idle: the codeword is taken in
the cycle it is offered (the cycle after the token's handshake), its errata rows are valid
b+4 cycles after its handshake as for any isolated codeword (the value scan does not wait for
the token), and its decision is offered at most ceil(Bs/2) cycles later than the bench's
budget for an isolated codeword (dec_budget), Bs the token's length: the token takes only the
decision scan's pops of its flag entries (one entry of two rows a cycle)."""

import pyuvm

from csee_base_test import ROW_LATENCY, CseeBaseTest, dec_budget
from csee_stimulus import CseeStimulus
from model.rs_model import profile_sets


@pyuvm.test()
class CseeSkipTest(CseeBaseTest):
    async def body(self):
        if not self.require_era_flags():
            return
        await self.interleaved()
        await self.timing()

    def skip_flags(self, prof):
        """Flagged positions of a skip token: the punctured ones plus none, all or a random
        set of the others."""
        rng = self.rng
        free = list(range(prof.punct, prof.n))
        roll = rng.random()
        if roll < 0.3:
            extra = free
        elif roll < 0.4:
            extra = []
        else:
            extra = rng.sample(free, rng.randrange(len(free) + 1))
        return list(range(prof.punct)) + extra

    def send_normal(self, stim, prof, pi):
        rng = self.rng
        roll = rng.random()
        e = rng.randrange(prof.punct, prof.nk + 1)
        dmax = stim.max_deg(prof, e)
        if roll < 0.5:
            self.send_case(self.random_decodable(prof), pi)
        elif roll < 0.65:
            self.send_beyond(self.random_beyond(prof), pi)
        elif roll < 0.8:
            stim.send_roots(prof, pi, stim.valid_roots(prof, rng.randrange(0, dmax + 1)),
                            "random roots")
        elif roll < 0.9:
            self.send_loc(prof, pi, self.loc_with_fail(self.random_decodable(prof)),
                          desc="degree failure")
        else:
            self.send_overflow(prof, pi, fail=int(rng.random() < 0.3))

    async def interleaved(self):
        stim = CseeStimulus(self)
        rng = self.rng
        count = 60 if self.params.p >= 16 else 40
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for c in range(count):
                if rng.random() < 0.35 and c < count - 2:
                    for _ in range(rng.choice((1, 1, 2, 3))):
                        pj = rng.choice(idx)
                        self.send_skip(rows[pj], pj, erasures=self.skip_flags(rows[pj]),
                                       desc=f"skip token, table {set_name}")
                else:
                    pi = rng.choice(idx)
                    self.send_normal(stim, rows[pi], pi)
            pi = rng.choice(idx)
            self.send_case(self.random_decodable(rows[pi]), pi, desc="after the batch")
            await self.drain()
            if self.holding:
                self.engine.error(f"table {set_name}: {len(self.holding)} codewords still "
                                  f"hold slots in the bench after the drain")
        self.figure(f"csee P={self.params.p} skip tokens interleaved: {self.skips_sent} skip "
                    f"tokens, {self.sb_dec.matched} decisions and {self.sb_rows.matched} errata "
                    f"rows of the other codewords matched in order")

    async def timing(self):
        p = self.params.p
        self.src.stall = 0.0
        self.flags_src.stall = 0.0
        self.err_sink.ready_prob = 1.0
        self.dec_sink.ready_prob = 1.0
        rows = list(profile_sets(self.params.config).values())[0]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        self.lat.clear()
        bad = 0
        parts = []
        for pi in idx:
            for pj in sorted({pi, self.rng.choice(idx)}):
                prof, tok = rows[pi], rows[pj]
                skip_ctx = self.send_skip(tok, pj, erasures=self.skip_flags(tok),
                                          desc="skip token ahead of an isolated codeword")
                start = len(self.src.sent)
                self.send_case(self.random_decodable(prof), pi, desc="after a skip token")
                follow = self.src.queue[-1]["ctx"]
                # Offer the token only once the flags of both are stored.
                self.in_gate = lambda item, follow=follow: follow in self.flags_done
                n_lat = len(self.lat)
                await self.drain()
                self.in_gate = None
                sent = self.src.sent[start:]
                if len(sent) != 2 or sent[0][1]["ctx"] != skip_ctx or len(self.lat) != n_lat + 1:
                    self.engine.error(f"{prof.name}: the token and the codeword after it were "
                                      f"not measured")
                    bad += 1
                    continue
                gap = sent[1][0] - sent[0][0]
                beats, row_lat, dec_lat = self.lat[-1]
                tok_pairs = -(-tok.beats(p) // 2)
                want_rows = [b + ROW_LATENCY for b in range(beats)]
                limit = tok_pairs + dec_budget(beats)
                problems = []
                if gap != 1:
                    problems.append(f"taken {gap} cycles after the token (offered after 1)")
                if row_lat != want_rows:
                    problems.append(f"in -> row latencies {row_lat[:4]}.., specified b+"
                                    f"{ROW_LATENCY}")
                if dec_lat > limit:
                    problems.append(f"in -> decision {dec_lat} cycles, limit {limit} "
                                    f"(ceil(Bs/2) {tok_pairs} + budget {dec_budget(beats)})")
                if problems:
                    bad += 1
                    self.engine.error(f"{prof.name} after a skip token of {tok.name}: "
                                      + "; ".join(problems))
                parts.append(f"{tok.name} -> {prof.name}: decision {dec_lat} (limit {limit})")
        self.figure(f"csee P={p} codeword after an isolated skip token, in -> decision "
                    f"cycles: " + "; ".join(parts))
        if bad:
            self.engine.error(f"{bad} codewords after a skip token missed their timing")
        self.lat.clear()
