"""ers_csee: timing with no stalls and both outputs always ready. First isolated codewords of
every profile of every table (the unit empty before each): the specification's latencies are
checked exactly (in handshake to errata row b valid b+4 cycles, one row a cycle, to the
decision B+4 cycles, one cycle after the last row); a difference fails. Then back-to-back
results of mixed profiles: a codeword every B cycles, so the errata rows of the run come one
per cycle with no gap (a gap fails; rows per cycle is a figure), and each decision one cycle
after its last row. Values are checked as in every test."""

import pyuvm

from csee_base_test import DEC_AFTER_LAST_ROW, CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeFullRateTest(CseeBaseTest):
    in_stall = 0.0
    errata_ready = 1.0
    dec_ready = 1.0

    async def body(self):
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
        self.check_latency("isolated codewords")
        rows = tables[0][1]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        start = len(self.err_sink.received)
        dstart = len(self.dec_sink.received)
        nrows = 0
        for _ in range(40):
            pi = self.rng.choice(idx)
            self.send_case(self.random_decodable(rows[pi]), pi)
            nrows += rows[pi].beats(self.params.p)
        # Short codewords back to back as well (the decision queue at one codeword a cycle
        # when B = 1).
        short = min(idx, key=lambda i: rows[i].beats(self.params.p))
        for _ in range(12):
            self.send_case(self.random_decodable(rows[short]), short)
            nrows += rows[short].beats(self.params.p)
        await self.drain()
        cycles = [item["_cycle"] for item in self.err_sink.received[start:]]
        span = cycles[-1] - cycles[0] + 1
        self.figure(f"csee P={self.params.p} back to back: {nrows} errata rows in {span} cycles "
                    f"({nrows / span:.3f} rows/cycle, specified 1.000)")
        gaps = [(a, b) for a, b in zip(cycles, cycles[1:]) if b != a + 1]
        if gaps:
            self.engine.error(f"back to back: {len(gaps)} gaps between errata rows with the "
                              f"results offered back to back and both outputs ready, first "
                              f"between cycles {gaps[0][0]} and {gaps[0][1]}")
        last_rows = [item["_cycle"] for item in self.err_sink.received[start:] if item["last"]]
        decs = [item["_cycle"] for item in self.dec_sink.received[dstart:]]
        late = [(r, d) for r, d in zip(last_rows, decs) if d != r + DEC_AFTER_LAST_ROW]
        if late or len(decs) != len(last_rows):
            self.engine.error(f"back to back: {len(late)} decisions not one cycle after their "
                              f"last rows (first {late[:1]}), {len(decs)} decisions for "
                              f"{len(last_rows)} codewords")
