"""ers_rbd: measured cycle figures against the budget of the rebuild unit (every output ready,
no input gap), for the specification's targets (enterprise RS(255,239) e = 16, RS(255,223)
e = 32, RS(528,514) e = 14; boot RS(255,247) and RS(528,520) e = 8) and smaller e:
  - constants: the job's first codeword offered as soon as its list is in; its first errata
    row valid at most max(in handshake, last plist transfer + e+20) + ceil(e/2)+4 cycles;
  - isolated codeword (constants ready, unit idle): in handshake to first errata row valid at
    most ceil(e/2)+4 cycles; rows one per cycle;
  - 32 codewords back to back: per-codeword initiation interval (in handshakes) at most
    max(ceil(e/2), rows sent)+1, in handshake to first row within the same budget, rows one
    per cycle;
  - the same 32 codewords at the decode stream's full rate (specification, "Decode pipeline and
    latency budget", sustained rate: every stage takes one codeword per B beats, B = (n+z)/P):
    initiation interval at most B;
  - a bad list: its jobfail pulse at most e+20 cycles after the last plist transfer.
Every figure is reported; a figure over its budget fails the test."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import bad_list, random_positions


def ceil_half(e):
    return (e + 1) // 2


@pyuvm.test()
class RbdPerfTest(RbdBaseTest):
    covers = ("rebuilt", "bad_list")
    in_stall = 0.0
    plist_stall = 0.0
    kes_ready = 1.0
    errata_ready = 1.0
    dec_ready = 1.0

    def over(self, text):
        self.engine.error("over budget: " + text)

    def check_rows(self, cw, label):
        gaps = [b - a for a, b in zip(cw.row_fv, cw.row_fv[1:])]
        if gaps and max(gaps) != 1:
            self.over(f"{label}: errata rows not one per cycle (first valid cycles "
                      f"{cw.row_fv[:12]})")

    async def measure(self, pi, e):
        rng = self.rng
        prof = self.rows[pi]
        p = self.params.p
        entries = random_positions(prof, rng, e - prof.punct, ["message", "parity", "edge"])
        # one job for the three phases: only its final codeword carries last_cw
        job = self.new_job(pi, entries)
        first = self.add_cw(job)
        await self.drain()
        if not first.row_fv or first.h_in is None:
            self.over(f"{prof.name} e={e}: no errata row for the first codeword")
            return
        rows = self.rows_sent(job)
        lat_budget = ceil_half(e) + 4
        ii_budget = max(ceil_half(e), rows) + 1
        label = f"{prof.name} e={e} rows={rows}"
        start = max(first.h_in, job.list_done + e + 20)
        c_lat = first.row_fv[0] - start
        c_total = first.row_fv[0] - job.list_done
        self.figure(f"rbd P={p} {label}: list -> first row of the first codeword {c_total} "
                    f"cycles (in handshake {first.h_in - job.list_done} after the list); "
                    f"first row {c_lat} cycles after max(in handshake, list + e+20) (budget "
                    f"{lat_budget})")
        if c_lat > lat_budget:
            self.over(f"{label}: first codeword's first row {c_total} cycles after the list, "
                      f"budget e+20 + ceil(e/2)+4 = {e + 20 + lat_budget}")
        # isolated codeword
        iso = self.add_cw(job)
        await self.drain()
        if not iso.row_fv or iso.dec_fv is None or iso.kes_fv is None:
            self.over(f"{prof.name} e={e}: isolated codeword without rows, decision or token")
            return
        lat = iso.row_fv[0] - iso.h_in
        self.figure(f"rbd P={p} {label}: isolated codeword in -> first row {lat} cycles "
                    f"(budget {lat_budget}), -> decision {iso.dec_fv - iso.h_in}, -> kes "
                    f"token {iso.kes_fv - iso.h_in}")
        if lat > lat_budget:
            self.over(f"{label}: isolated codeword in -> first row {lat} cycles, budget "
                      f"{lat_budget}")
        self.check_rows(iso, label + " isolated")
        # back to back
        run = [self.add_cw(job, last_cw=int(k == 31)) for k in range(32)]
        await self.drain()
        if any(not cw.row_fv for cw in run):
            self.over(f"{prof.name} e={e}: back-to-back codewords without rows")
            return
        gaps = [b.h_in - a.h_in for a, b in zip(run, run[1:])]
        lats = [cw.row_fv[0] - cw.h_in for cw in run]
        ii = max(gaps)
        nbytes = -(-((prof.n - prof.punct) * prof.m) // 8)
        self.figure(f"rbd P={p} {label}: 32 back to back: initiation interval "
                    f"{min(gaps)}..{ii} cycles (budget {ii_budget}), {nbytes / ii:.1f} input "
                    f"bytes per cycle at the worst interval; in -> first row "
                    f"{min(lats)}..{max(lats)} cycles (budget {lat_budget})")
        if ii > ii_budget:
            self.over(f"{label}: initiation interval {ii} cycles, budget {ii_budget} "
                      f"(intervals {gaps[:12]})")
        beats = -(-prof.n // p)
        self.figure(f"rbd P={p} {label}: full rate: initiation interval {ii} cycles against "
                    f"B = {beats} beats a codeword")
        if ii > beats:
            self.over(f"{label}: initiation interval {ii} cycles, longer than the codeword's "
                      f"{beats} beats (the decode stream's full rate)")
        if max(lats) > lat_budget:
            self.over(f"{label}: back to back in -> first row up to {max(lats)} cycles, "
                      f"budget {lat_budget} ({lats[:12]})")
        for cw in run:
            self.check_rows(cw, label + " back to back")

    async def measure_bad(self, pi):
        rng = self.rng
        prof = self.rows[pi]
        room = prof.nk - prof.punct
        entries = bad_list(prof, rng, "repeat", room)
        job = self.add_job(pi, entries, specs=[None])
        await self.drain()
        e = len(entries) + prof.punct
        if not job.fails:
            return
        lat = job.fails[0] - job.list_done
        self.figure(f"rbd P={self.params.p} {prof.name}: bad list of {len(entries)} entries "
                    f"(e={e}): list -> jobfail {lat} cycles (budget e+20 = {e + 20})")
        if lat > e + 20:
            self.over(f"{prof.name}: jobfail {lat} cycles after the list, budget {e + 20}")

    async def body(self):
        rows = list(rbd_profile_sets(self.params.config).values())[0]
        self.load_table(rows)
        await self.engine.cycles(2)
        if self.params.config in ("enterprise", "wide"):
            targets = [(0, 16), (2, 32), (1, 14), (0, 1), (0, 8), (1, 2), (2, 17)]
        else:
            targets = [(0, 8), (1, 8), (0, 1), (0, 4), (1, 3)]
        for pi, e in targets:
            await self.measure(pi, e)
        for pi in self.prof.valid_indices():
            await self.measure_bad(pi)
        self.outcome_figure("perf")
