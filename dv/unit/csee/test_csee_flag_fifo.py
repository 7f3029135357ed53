"""ers_csee: capacity of the erasure-flag FIFO. The architecture's decision scan: the flag FIFO
is deep enough for every codeword that holds a buffer slot, so it never throttles the stream;
N_SLOTS (4 enterprise, 2 boot) codewords hold slots at most.

Phase 1: N_SLOTS codewords of the longest profile of the configuration's tables (n = 1023 in
GF(2^10): B = 64 at P = 16, 256 at P = 4) offered on era_flags back to back with no solver
result given: every beat must be taken in the cycle it is offered, so the N_SLOTS*B beats take
exactly N_SLOTS*B cycles. Then one codeword more is offered (it may wait: the count of beats
it got in is a figure) and the results follow one at a time; every codeword decodes exactly.
Phase 2: the same with the unit busy, mixed profiles (the longest among them), random gaps on
era_flags and random ready on both outputs, the next codeword's flags started only while
fewer than N_SLOTS codewords hold slots (as the codeword buffer would allow): a beat refused
then fails (the check of every test, counted in the figure). Phase 3: the flags run ahead
without that limit (the FIFO may refuse beats beyond N_SLOTS codewords), all codewords exact.
Needs the era_flags port."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import profile_sets


@pyuvm.test()
class CseeFlagFifoTest(CseeBaseTest):
    flags_stall = 0.0
    in_stall = 0.0
    errata_ready = 1.0
    dec_ready = 1.0

    async def body(self):
        if not self.require_era_flags():
            return
        p = self.params.p
        tables = list(profile_sets(self.params.config).items())
        set_name, rows = max(tables, key=lambda t: max(r.beats(p) for r in t[1] if r))
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        longest = max(idx, key=lambda i: rows[i].beats(p))
        beats = rows[longest].beats(p)
        # Phase 1: N_SLOTS longest codewords' flags, no result released.
        self.hold = True
        self.in_gate = lambda item: not self.hold
        start = len(self.flags_src.sent)
        for _ in range(self.n_slots):
            self.send_case(self.random_decodable(rows[longest]), longest,
                           desc=f"flags of {self.n_slots} codewords queued")
        want = self.n_slots * beats
        await self.engine.wait_until(lambda: len(self.flags_src.sent) >= start + want,
                                     want + 50, f"{want} flag beats of {self.n_slots} codewords")
        sent = self.flags_src.sent[start:start + want]
        if len(sent) == want:
            span = sent[-1][0] - sent[0][0] + 1
            self.figure(f"csee P={p} flag FIFO: {self.n_slots} codewords of {rows[longest].name} "
                        f"(B = {beats}), {want} beats taken in {span} cycles (specified {want})")
            if span != want:
                self.engine.error(f"flag FIFO: {want} beats of {self.n_slots} codewords took "
                                  f"{span} cycles, offered back to back")
        self.send_case(self.random_decodable(rows[longest]), longest,
                       desc="one codeword beyond N_SLOTS")
        await self.engine.cycles(2 * beats)
        extra = len(self.flags_src.sent) - start - want
        self.figure(f"csee P={p} flag FIFO: the codeword beyond N_SLOTS got {extra} of {beats} "
                    f"beats in while the others waited for their results")
        self.hold = False
        await self.drain()
        # Phase 2: flags started only while fewer than N_SLOTS codewords hold slots.
        self.flags_src.stall = 0.3
        self.src.stall = 0.2
        self.err_sink.ready_prob = 0.7
        self.dec_sink.ready_prob = 0.7
        self.flags_src.gate = self._slot_free
        for _ in range(40 if p >= 16 else 16):
            pi = longest if self.rng.random() < 0.4 else self.rng.choice(idx)
            self.send_case(self.random_decodable(rows[pi]), pi, desc="limited to N_SLOTS")
        await self.drain()
        # Phase 3: flags ahead without the limit.
        self.flags_src.gate = None
        for _ in range(30 if p >= 16 else 12):
            pi = self.rng.choice(idx)
            self.send_case(self.random_decodable(rows[pi]), pi, desc="flags running ahead")
        await self.drain()

    def _slot_free(self, item):
        """A codeword's first beat only while fewer than N_SLOTS codewords hold slots."""
        return not item["sof"] or len(self.holding) < self.n_slots
