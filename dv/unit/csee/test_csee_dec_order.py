"""ers_csee: ordering of the two outputs. ers_dec_if and ers_errata_if: the decision comes
independently of the codeword's errata rows (before, between or after them); decisions come in
codeword order, and so do the rows. The architecture's decision scan: the decision is offered
as soon as it is formed, independently of the errata rows.

Phase 1, rows held: isolated codewords of the shortest and longest profiles with the errata
ready held low until the codeword's decision has been taken: the decision must still be
offered, at most ceil(B/2)+3 cycles after the in handshake (the bench's reading of the latency
budget, see dec_budget), and the rows follow. Phase 2, decision held: the decision ready held
low until the codeword's last row has been taken: every row must still come. Phase 3: random
ready on both outputs in three mixes (decision sink mostly ready and errata sink often
stalled, the reverse, both rarely ready), short codewords (B of a few rows) frequent, so
several decisions and rows wait at once. In every phase both scoreboards check their own
order, and the order seen (decision before, between or after its rows) is a figure."""

import pyuvm

from csee_base_test import CseeBaseTest, dec_budget
from model.rs_model import profile_sets


@pyuvm.test()
class CseeDecOrderTest(CseeBaseTest):
    errata_ready = 0.5
    dec_ready = 0.9

    async def body(self):
        p = self.params.p
        rows = list(profile_sets(self.params.config).values())[-1]
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        by_len = sorted(idx, key=lambda i: rows[i].beats(p))
        ends = sorted({by_len[0], by_len[-1]})
        # Phase 1: rows held until the decision is taken.
        self.dec_taken = True
        self.err_sink.ready_fn = lambda cycle: self.dec_taken
        self.dec_sink.ready_prob = 1.0
        late = []
        for pi in ends:
            for _ in range(3):
                self.dec_taken = False
                n_dec = len(self.dec_sink.received)
                self.send_case(self.random_decodable(rows[pi]), pi, desc="rows held")
                ok = await self.engine.wait_until(
                    lambda: len(self.dec_sink.received) > n_dec, 2000,
                    f"a decision of {rows[pi].name} with its errata rows held")
                self.dec_taken = True
                n_lat = len(self.lat)
                await self.drain()
                if ok and len(self.lat) > n_lat:
                    beats, _, lat = self.lat[-1]
                    if lat > dec_budget(beats):
                        late.append((beats, lat))
        if late:
            self.engine.error(f"rows held: decisions offered after the budget: (B, cycles) "
                              f"{late[:4]}, budget ceil(B/2)+3")
        self.err_sink.ready_fn = None
        # Phase 2: decision held until the codeword's last row is taken.
        self.err_sink.ready_prob = 1.0
        self.rows_taken = True
        self.dec_sink.ready_fn = lambda cycle: self.rows_taken
        for pi in ends:
            for _ in range(3):
                self.rows_taken = False
                n_rows = len(self.err_sink.received)
                self.send_case(self.random_decodable(rows[pi]), pi, desc="decision held")
                await self.engine.wait_until(
                    lambda: len(self.err_sink.received) >= n_rows + rows[pi].beats(p), 4000,
                    "errata rows with the decision held")
                self.rows_taken = True
                await self.drain()
        self.dec_sink.ready_fn = None
        # Phase 3: random ready on both outputs.
        short = by_len[:2]
        for err_rdy, dec_rdy in ((0.5, 0.9), (0.9, 0.2), (0.3, 0.3)):
            self.err_sink.ready_prob = err_rdy
            self.dec_sink.ready_prob = dec_rdy
            for _ in range(30):
                pi = self.rng.choice(short if self.rng.random() < 0.6 else idx)
                if self.rng.random() < 0.8:
                    self.send_case(self.random_decodable(rows[pi]), pi)
                else:
                    self.send_beyond(self.random_beyond(rows[pi]), pi)
            await self.drain()
