"""ers_csee: parity of the erasure-flag FIFO (the architecture's "RAM parity", RAM 6 Chien
erasure flags: the entry is used when the decision scan reads it; the codeword's decision
carries discard and its job fails). Expected values from the specification and the bench's own
count of the FIFO's words, not from the RTL:

* the parity injection (par_inj_t for PAR_EFLAGS) inverts the stored parity of the FIFO's next
  COUNT writes; one write is one entry (two rows of flags of one codeword, or its odd last
  row), so the entries hit are the next COUNT entries of the codewords whose flags follow;
* entries take the FIFO's words in order from word 0 after reset, wrapping at the unit
  chapter's depth N_SLOTS * ceil(ceil(1023/P)/2);
* a codeword with a failed entry gets a decision with ctx.discard set (its other fields are
  not checked: the codeword is discarded); every other codeword's decision is exact;
* each failed entry is reported once on the unit's perr entry 0 (a register output) with the
  entry's word address, job = 1 and the codeword's job slot; nothing else is reported. An
  entry of a codeword already discarded (ctx.discard in its solver result) is not used, as the
  unit chapter decides: no report;
* an injection for another RAM changes nothing.

Phases: single injections of one entry and of every entry of a codeword (byte 0 and every
byte), an injection running into the next codeword (each of the two discarded, the one after
exact), a discarded codeword, another RAM's injection; then random injections under traffic
(random gaps, random output ready, the FIFO wrapping), each injection loaded while no flag
beat is in flight, so the entries it hits are known. Needs the era_flags port."""

import pyuvm

from csee_base_test import CseeBaseTest
from model.rs_model import CTX_DISCARD_BIT, CTX_SLOT_LSB, profile_sets

PAR_CBUF = 4
PAR_EFLAGS = 6
DISCARD_BIT = CTX_DISCARD_BIT  # cw_ctx_t discard (model.rs_model.pack_ctx)
SLOT_SHIFT = CTX_SLOT_LSB


class ParityAgent:
    """Drives the injection input (one load cycle per request, else idle) and records every
    report of perr entry 0."""

    def __init__(self, test):
        self.test = test
        dut = test.dut
        self.h_load = dut.inj_load
        self.h_ram = dut.inj_ram
        self.h_count = dut.inj_count
        self.h_all = dut.inj_all
        self.pending = []
        self.reports = []  # (cycle, addr, job, slot)
        self._idle()

    def _idle(self):
        self.h_load.value = 0
        self.h_ram.value = 0
        self.h_count.value = 0
        self.h_all.value = 0

    def inject(self, ram, count, all_bytes):
        self.pending.append((ram, count, all_bytes))

    def drive(self, cycle):
        if self.pending:
            ram, count, all_bytes = self.pending.pop(0)
            self.h_load.value = 1
            self.h_ram.value = ram
            self.h_count.value = count
            self.h_all.value = int(all_bytes)
        else:
            self._idle()

    def sample(self, cycle):
        if self.test.engine.in_reset:
            return
        if int(self.test.dut.perr_valid.value):
            self.reports.append((cycle, int(self.test.dut.perr_addr.value),
                                 int(self.test.dut.perr_job.value),
                                 int(self.test.dut.perr_slot.value)))


@pyuvm.test()
class CseeFlagParityTest(CseeBaseTest):
    flags_stall = 0.2
    in_stall = 0.3
    errata_ready = 0.7
    dec_ready = 0.7

    def build_env(self):
        super().build_env()
        self.par = self.engine.add_agent(ParityAgent(self))
        self.engine.watch_registered("perr_valid")
        p = self.params.p
        self.ef_depth = self.n_slots * (-(-(-(-1023 // p)) // 2))
        self.ef_words = 0  # entries written since reset
        self.inj_left = 0  # injected writes still to come (the bench's copy of the count)
        self.want_reports = []  # (addr, slot) in order
        self.force_discard = 0
        self.n_hit = 0

    def next_ctx(self, prof_idx, discard=None, last_cw=None):
        return super().next_ctx(prof_idx, discard=self.force_discard, last_cw=last_cw)

    def dec_expectation(self, prof, ctx):
        """The entries of this codeword hit by the injection count: its decision discarded,
        one report per hit entry (none for a codeword already discarded)."""
        entries = -(-prof.beats(self.params.p) // 2)
        hit = min(self.inj_left, entries)
        self.inj_left -= hit
        discarded = bool(ctx & DISCARD_BIT)
        if hit and not discarded:
            slot = ctx >> SLOT_SHIFT
            for k in range(hit):
                self.want_reports.append(((self.ef_words + k) % self.ef_depth, slot))
        self.ef_words += entries
        if hit:
            self.n_hit += 1
            return ctx | DISCARD_BIT, False
        return ctx, True

    async def inject(self, ram, count, all_bytes=False):
        """Load an injection while no flag beat is in flight (every earlier codeword's flags
        written), so that the bench knows the entries it hits."""
        await self.engine.wait_until(self.flags_src.idle, 20000, "flag beats sent")
        await self.engine.cycles(2)
        self.par.inject(ram, count, all_bytes)
        await self.engine.cycles(2)
        if ram == PAR_EFLAGS:
            self.inj_left = count

    def check_reports(self, label):
        got = [(a, s) for _, a, _, s in self.par.reports]
        jobs = [j for _, _, j, _ in self.par.reports]
        if got != self.want_reports:
            first = next((k for k in range(min(len(got), len(self.want_reports)))
                          if got[k] != self.want_reports[k]), min(len(got),
                                                                  len(self.want_reports)))
            self.engine.error(f"{label}: {len(got)} parity reports (word, slot), expected "
                              f"{len(self.want_reports)}; first difference at report {first}: "
                              f"got {got[first:first + 3]}, expected "
                              f"{self.want_reports[first:first + 3]}")
        if any(j != 1 for j in jobs):
            self.engine.error(f"{label}: a parity report without job = 1")

    async def body(self):
        if not self.require_era_flags():
            return
        p = self.params.p
        # The table with both odd and even B (a codeword's odd last entry is half empty).
        sets = list(profile_sets(self.params.config).values())
        rows = max(sets, key=lambda t: len({r.beats(p) % 2 for r in t if r}))
        self.prof.load(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        odd = [i for i in idx if rows[i].beats(p) % 2 == 1 and rows[i].beats(p) > 2]
        multi = [i for i in idx if rows[i].beats(p) > 2]
        a = odd[0] if odd else multi[0]
        b = self.rng.choice(idx)

        def cw(pi, desc):
            self.send_case(self.random_decodable(rows[pi]), pi, desc=desc)

        ent_a = -(-rows[a].beats(p) // 2)
        self.figure(f"csee P={p} flag parity: FIFO depth {self.ef_depth} entries; profile "
                    f"{rows[a].name} B = {rows[a].beats(p)}, {ent_a} entries")
        cw(b, "clean, before any injection")
        # One entry, byte 0.
        await self.inject(PAR_EFLAGS, 1)
        cw(a, "first entry's parity inverted")
        cw(b, "clean after the injected codeword")
        await self.drain()
        self.check_reports("one entry")
        # Every entry of a codeword, every byte's parity bit.
        await self.inject(PAR_EFLAGS, ent_a, all_bytes=True)
        cw(a, "every entry's parity inverted (all bytes)")
        await self.drain()
        self.check_reports("every entry")
        # The count runs one entry into the next codeword; the one after is exact.
        await self.inject(PAR_EFLAGS, ent_a + 1)
        cw(a, "every entry inverted, the count running on")
        cw(b, "first entry inverted (the count of the codeword before)")
        cw(b, "clean after two discarded codewords")
        await self.drain()
        self.check_reports("into the next codeword")
        # A codeword already discarded: no report.
        await self.inject(PAR_EFLAGS, 1)
        self.force_discard = 1
        cw(a, "already discarded, first entry inverted")
        self.force_discard = 0
        cw(b, "clean after the discarded codeword")
        await self.drain()
        self.check_reports("discarded codeword")
        # Another RAM's injection: no effect on the flag FIFO.
        await self.inject(PAR_CBUF, 5, all_bytes=True)
        for _ in range(3):
            cw(self.rng.choice(idx), "after an injection for the codeword buffer")
        await self.drain()
        self.check_reports("other RAM")
        # Random injections under traffic; the FIFO's words wrap.
        self.flags_src.stall = 0.3
        self.err_sink.ready_prob = 0.6
        self.dec_sink.ready_prob = 0.6
        target = 3 * self.ef_depth
        while self.ef_words < target:
            if self.rng.random() < 0.4:
                await self.inject(PAR_EFLAGS, self.rng.randrange(1, 4),
                                  all_bytes=self.rng.random() < 0.5)
            self.force_discard = 1 if self.rng.random() < 0.1 else 0
            for _ in range(self.rng.randrange(1, 4)):
                cw(self.rng.choice(idx), "random traffic")
            self.force_discard = 0
        await self.drain()
        self.check_reports("random traffic")
        self.figure(f"csee P={p} flag parity: {self.n_hit} codewords discarded by a failed "
                    f"entry, {len(self.par.reports)} reports, {self.ef_words} entries written "
                    f"({self.ef_words // self.ef_depth} wraps of the FIFO)")
