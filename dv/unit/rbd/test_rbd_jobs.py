"""ers_rbd: many jobs back to back on random slots with different lists and profiles: rebuild
jobs of random e (clean, fallen-back and discarded codewords), jobs with bad lists and decode
jobs, lists sent while the previous job's last codewords are still to come, short input gaps
and random ready on every output."""

import pyuvm

from rbd_base_test import RbdBaseTest, rbd_profile_sets
from rbd_ref import BAD_KINDS, bad_list, random_positions


@pyuvm.test()
class RbdJobsTest(RbdBaseTest):
    covers = ("rebuilt", "fallback", "pass", "bad_list", "discard")
    in_stall = 0.1
    plist_stall = 0.1

    async def body(self):
        rng = self.rng
        count = 60 if self.params.p == 16 else 40
        for set_name, rows in rbd_profile_sets(self.params.config).items():
            self.load_table(rows)
            await self.engine.cycles(2)
            idx = self.prof.valid_indices()
            for _ in range(count):
                pi = rng.choice(idx)
                prof = rows[pi]
                room = prof.nk - prof.punct
                r = rng.random()
                n_cw = rng.randint(1, 4)
                if r < 0.15:
                    job = self.new_job(pi, rebuild=False)
                    for k in range(n_cw):
                        self.add_cw(job, last_cw=int(k == n_cw - 1))
                    continue
                if r < 0.25:
                    kinds = [k for k in BAD_KINDS if (k != "range_low" or prof.punct) and
                             (k != "repeat" or room >= 2)]
                    kind = rng.choice(kinds)
                    entries = bad_list(prof, rng, kind,
                                       rng.randint(2 if kind == "repeat" else 1, room))
                else:
                    entries = random_positions(prof, rng, rng.randint(0, room))
                e = len(entries) + prof.punct
                specs = []
                for _ in range(n_cw):
                    n_err = 0
                    if e < prof.nk and rng.random() < 0.2:
                        n_err = rng.randint(1, prof.nk - e)
                    specs.append({"n_err": n_err, "discard": int(rng.random() < 0.1)})
                self.add_job(pi, entries, specs=specs)
            await self.drain()
        self.outcome_figure("jobs")
