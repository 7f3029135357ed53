"""ers_era: long stalls on each handshake with the syndromes of the eager fork's timing.
The architecture's decode stream reaches this unit and the syndrome computer through an eager
fork, so a codeword's syndromes may be offered before this unit has taken its last beat (two
cycles after that beat is first offered here, the syndrome computer having taken it at once),
or long after it. Random codewords of the short profiles of every table (e = 0, 0 < e <= n-k
and overflow mixed) with the output held not ready for long random windows (up to several
codewords' worth of cycles), the syndromes offered early or late at random, and input gaps.
A result finished while the output register is full must wait and leave in order; an e = 0
codeword behind a busy engine must wait for it; a locator built while the previous one is
still held must wait. Values and order are checked as in every test."""

import pyuvm

from era_base_test import SYN_LATENCY, EraBaseTest
from model.rs_model import make_case, profile_sets


@pyuvm.test()
class EraStallsTest(EraBaseTest):
    in_stall = 0.2
    synd_stall = 0.0

    def build_env(self):
        super().build_env()
        self.early = {}
        self.late = {}
        self.synd.gate = self._gate_fork
        self.sink.ready_fn = self._ready
        self.win_end = 0
        self.win_ready = True

    def _ready(self, cycle):
        """Alternate windows: ready (with random single-cycle gaps) and held low."""
        rng = self.rng
        if cycle >= self.win_end:
            self.win_ready = not self.win_ready
            span = rng.randrange(4, 40) if self.win_ready else rng.randrange(20, 300)
            self.win_end = cycle + span
        return self.win_ready and rng.random() < 0.9

    def _gate_fork(self, item):
        """Syndromes offered no earlier than the eager fork allows: SYN_LATENCY cycles after
        the codeword's last beat was first offered to this unit (early), or after it was taken
        plus a random delay (late)."""
        ctx = item["ctx"]
        cycle = self.engine.cycle
        if ctx in self.early:
            cur = self.src.cur
            if cur is not None and cur["ctx"] == ctx and cur["eof"] and \
                    self.src.first_offer is not None:
                return cycle >= self.src.first_offer + SYN_LATENCY
            done = self.eof_cycle.get(ctx)
            return done is not None and cycle >= done + SYN_LATENCY
        done = self.eof_cycle.get(ctx)
        return done is not None and cycle >= done + SYN_LATENCY + self.late.get(ctx, 0)

    async def body(self):
        rng = self.rng
        count = 0
        for set_name, rows in profile_sets(self.params.config).items():
            short = [i for i, r in enumerate(rows) if r is not None and r.n <= 255]
            if not short:
                continue
            self.prof.load(rows)
            await self.engine.cycles(2)
            for _ in range(36 if self.params.p == 16 else 24):
                pi = rng.choice(short)
                prof = rows[pi]
                kind = rng.random()
                if kind < 0.4:
                    # no erasures besides the punctured parity (e = 0 for p = 0)
                    v = rng.randrange(0, (prof.nk - prof.punct) // 2 + 1)
                    case = make_case(prof, rng, v, 0, check_decode=False)
                else:
                    case = self.random_case(prof, ovf_prob=0.0 if kind < 0.9 else 1.0)
                ctx = self.next_ctx(pi)
                if rng.random() < 0.5:
                    self.early[ctx] = True
                else:
                    self.late[ctx] = rng.choice([0, 0, rng.randrange(1, 40),
                                                 rng.randrange(40, 200)])
                self.send_case(case, pi, ctx=ctx, desc=f"table {set_name} stalls")
                count += 1
            await self.drain(limit=200000)
        self.logger.info(f"checked {self.sb.matched} of {count} codewords")
