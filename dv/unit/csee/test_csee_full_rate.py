"""ers_csee: timing with no stalls and both outputs always ready, the erasure flags offered
without gaps. First isolated codewords of every profile of every table (the unit empty before
each, the codeword's flags taken before its result): errata row b valid b+4 cycles after the
in handshake, one row a cycle (the unit chapter), and the decision offered at most
ceil(B/2)+3 cycles after the in handshake (the bench's reading of the architecture's latency
budget: RS(255,239) at P = 16, B = 16, a solver result at 23, the decision by 34: 11 cycles);
a difference fails, and the decision latency of the configuration's RS(255,239)-sized
codeword (B = 16 at P = 16, 8 at P = 32; boot: RS(255,247), B = 64) is printed. Then
back-to-back results of mixed profiles, the decode stream's flags N_SLOTS codewords ahead of
the first result (as the pipeline's syndrome and solver stages put them) and then one beat a
cycle: a codeword every B cycles, so the errata rows of the run come one per cycle with no gap
(a gap fails; rows per cycle is a figure), and every codeword gets its decision; also the
shipped RS(255,239) (up to 8 errors) and RS(255,223) (16 errors each) codes, 32 codewords each
back to back, and one-row and two-row codewords (a codeword every cycle or two; profiles of the
short-code tables). The long run goes from long to short codewords (from short to long, the
flags of a long codeword take longer than the scan of the short ones ahead of it when only
N_SLOTS codewords may be ahead: the stream, not the unit, would set the pace); short-to-long
orders come in rounds of N_SLOTS codewords whose flags are all in before the first result.
Values are checked as in every test."""

import pyuvm

from csee_base_test import CseeBaseTest, dec_budget
from csee_stimulus import SHORT_TABLES
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class CseeFullRateTest(CseeBaseTest):
    in_stall = 0.0
    flags_stall = 0.0
    errata_ready = 1.0
    dec_ready = 1.0

    async def body(self):
        p = self.params.p
        tables = list(profile_sets(self.params.config).items())
        for set_name, rows in tables:
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                for keep in (0.25, 1.0):
                    self.send_case(self.random_decodable(rows[pi], keep=keep), pi)
                    await self.drain()
                self.send_beyond(self.random_beyond(rows[pi]), pi)
                await self.drain()
                self.send_overflow(rows[pi], pi)
                await self.drain()
        # The shipped RS(255,k) profile (table row 0 of the first table).
        ref_beats = tables[0][1][0].beats(p)
        ref = [dec for beats, _, dec in self.lat if beats == ref_beats]
        if ref:
            self.figure(f"csee P={p} decision latency of {tables[0][1][0].name} (B = "
                        f"{ref_beats}), idle unit: {min(ref)}..{max(ref)} cycles from the in "
                        f"handshake, budget {dec_budget(ref_beats)}")
        self.check_latency("isolated codewords")
        rows = tables[0][1]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        # Long to short: 40 of mixed profiles, then 12 of the shortest.
        picks = sorted((self.rng.choice(idx) for _ in range(40)),
                       key=lambda i: -rows[i].beats(p))
        short = min(idx, key=lambda i: rows[i].beats(p))
        await self.back_to_back(rows, picks + [short] * 12, "back to back, long to short")
        # Rounds of N_SLOTS codewords in random order (short before long too), all their flags
        # in before the first result.
        for r in range(8):
            picks = [self.rng.choice(idx) for _ in range(self.n_slots)]
            await self.back_to_back(rows, picks, f"back to back, round {r} of N_SLOTS")
        # The shipped codes at their rates: RS(255,239) with up to 8 errors and RS(255,223)
        # with 16 errors in every codeword, 32 of each back to back (B = 16 at P = 16, 8 at
        # P = 32: each scan must take the next codeword in the cycle of the previous one's last
        # row). Configurations without these profiles (boot) skip it.
        for n, k, max_v, exact in ((255, 239, 8, False), (255, 223, 16, True)):
            pick = [i for i in idx if (rows[i].m, rows[i].n, rows[i].k, rows[i].punct) ==
                    (8, n, k, 0)]
            if not pick:
                continue

            def make(prof, max_v=max_v, exact=exact):
                v = max_v if exact else self.rng.randrange(max_v + 1)
                return make_case(prof, self.rng, v, 0, check_decode=False)

            await self.back_to_back(rows, [pick[0]] * 32,
                                    f"back to back, {rows[pick[0]].name}, "
                                    f"{'v = ' if exact else 'v <= '}{max_v}", make=make)
        # One-row and two-row codewords back to back: a codeword every cycle or two, and a
        # decision as often.
        for set_name, rows in SHORT_TABLES[self.params.config].items():
            if any(r is not None and r.beats(p) > 2 for r in rows):
                continue
            self.prof.load(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for pi in idx:
                await self.back_to_back(rows, [pi] * 16, f"back to back, {rows[pi].name}")

    async def back_to_back(self, rows, picks, label, make=None):
        """The codewords of the profile rows picked, results offered back to back once the
        flags of the first N_SLOTS codewords are in (as the pipeline's syndrome and solver
        stages put the decode stream ahead of the results): the errata rows must come one per
        cycle with no gap, and every codeword gets its decision. make(prof): the decodable
        case of each codeword (default: random_decodable)."""
        p = self.params.p
        start = len(self.err_sink.received)
        dstart = len(self.dec_sink.received)
        fstart = len(self.flags_src.sent)
        lead = min(self.n_slots, len(picks))
        self.lead = False

        def lead_gate(item):
            if not self.lead:
                eofs = sum(1 for _, beat in self.flags_src.sent[fstart:] if beat["eof"])
                self.lead = eofs >= lead
            return self.lead

        self.in_gate = lead_gate
        nrows = 0
        make = make or self.random_decodable
        for pi in picks:
            self.send_case(make(rows[pi]), pi)
            nrows += rows[pi].beats(p)
        await self.drain()
        self.in_gate = None
        cycles = [item["_cycle"] for item in self.err_sink.received[start:]]
        span = cycles[-1] - cycles[0] + 1
        self.figure(f"csee P={p} {label}: {len(picks)} codewords, {nrows} errata rows in "
                    f"{span} cycles ({nrows / span:.3f} rows/cycle, specified 1.000)")
        gaps = [(a, b) for a, b in zip(cycles, cycles[1:]) if b != a + 1]
        if gaps:
            self.engine.error(f"{label}: {len(gaps)} gaps between errata rows with the "
                              f"results offered back to back and both outputs ready, first "
                              f"between cycles {gaps[0][0]} and {gaps[0][1]}")
        decs = len(self.dec_sink.received) - dstart
        if decs != len(picks):
            self.engine.error(f"{label}: {decs} decisions for {len(picks)} codewords")
