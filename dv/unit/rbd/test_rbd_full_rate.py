"""ers_rbd: non-rebuild codewords at full rate. With every output ready and no input gap, a
run of decode codewords into the idle unit is taken one per cycle and each leaves on kes one
cycle after its in handshake (one register stage), unchanged; then decode codewords between
the codewords of a rebuild job whose constants are ready (checked for values and order, the
in handshakes per codeword reported)."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import random_positions


@pyuvm.test()
class RbdFullRateTest(RbdBaseTest):
    covers = ("pass", "rebuilt")
    in_stall = 0.0
    plist_stall = 0.0
    kes_ready = 1.0
    errata_ready = 1.0
    dec_ready = 1.0

    async def body(self):
        rng = self.rng
        rows = list(rbd_profile_sets(self.params.config).values())[0]
        self.load_table(rows)
        await self.engine.cycles(2)
        idx = self.prof.valid_indices()
        for rnd in range(2):
            job = self.new_job(rng.choice(idx), rebuild=False, slot=rnd)
            run = [self.add_cw(job, last_cw=int(k == 63)) for k in range(64)]
            await self.drain()
            if any(cw.kes_fv is None for cw in run):
                self.engine.error("decode codewords missing on kes")
                continue
            gaps = [b.h_in - a.h_in for a, b in zip(run, run[1:])]
            lat = [cw.kes_fv - cw.h_in for cw in run]
            self.figure(f"rbd P={self.params.p} decode codewords back to back: in handshake "
                        f"interval {min(gaps)}..{max(gaps)} cycles, in -> kes valid "
                        f"{min(lat)}..{max(lat)} cycles (budget 1 and 1)")
            if max(gaps) != 1:
                self.engine.error(f"decode codewords not taken at full rate: intervals "
                                  f"{gaps[:16]}")
            if max(lat) != 1 or min(lat) != 1:
                self.engine.error(f"decode codeword in -> kes valid not one register stage: "
                                  f"{lat[:16]}")
        # decode codewords between the codewords of a rebuild job with its constants ready
        pi = idx[0]
        prof = rows[pi]
        e = prof.nk // 2
        rjob = self.new_job(pi, random_positions(prof, rng, e - prof.punct), slot=2)
        await self.engine.wait_until(lambda: rjob.list_done is not None, 1000, "list sent")
        await self.engine.cycles(e + 25)
        djob = self.new_job(rng.choice(idx), rebuild=False, slot=3)
        mixed = []
        for k in range(24):
            if k % 3 == 0:
                mixed.append(self.add_cw(rjob, last_cw=int(k == 21)))
            else:
                mixed.append(self.add_cw(djob, last_cw=int(k == 23)))
        await self.drain()
        gaps = [b.h_in - a.h_in if None not in (a.h_in, b.h_in) else None
                for a, b in zip(mixed, mixed[1:])]
        self.figure(f"rbd P={self.params.p} decode codewords between rebuild codewords "
                    f"({prof.name}, e={rjob.e}): in handshake intervals {gaps}")
        self.outcome_figure("full rate")
