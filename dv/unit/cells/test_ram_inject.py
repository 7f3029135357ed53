"""RAM wrappers (ers_ram_1r1w, ers_ram_1p; flip-flop and macro sizes): the parity injection
of the wrapper header and the architecture chapter ("RAM parity", injection). Each phase writes
a set of words, compares the inverted parity bits of each write with the values the
specification gives, and reads every word back: rd_perr must flag exactly byte 0 (one-shot and
COUNT writes), every byte (ALL, the last byte partial), or nothing. Phases: one-shot, ALL,
COUNT = n over a burst of back-to-back writes (with reads between them on the single-port
wrapper, which do not count), COUNT = 0 cancelling a pending injection, loads for every other
RAM number having no effect (neither arming nor cancelling), a load in the cycle of a write
taking effect from the next write, and the reset clearing a pending injection. Finally every
word is read back once more."""

import pyuvm

from ram_base_test import N_RAM_IDS, RAM_SCOPES, RamBaseTest


class RamInjectTest(RamBaseTest):
    async def body(self):
        drv = self.drv
        rid = drv.par_id
        full = (1 << drv.model.ng) - 1
        await self.write_all()
        await self.read_back(range(drv.depth), "clean words")

        # One-shot: byte 0 of the next write only.
        await drv.cycle(inj=(rid, 1, 0))
        await self.phase("one-shot", [1, 0, 0, 0], gaps=True)
        # ALL: every byte's bit of the next write.
        await drv.cycle(inj=(rid, 1, 1))
        await self.phase("ALL", [full, 0, 0], gaps=True)
        # COUNT = n over a burst of back-to-back writes, byte 0 and then every byte.
        for all_ in (0, 1):
            n = self.rng.randint(2, min(8, drv.depth - 3))
            await drv.cycle(inj=(rid, n, all_))
            await self.phase(f"COUNT = {n}, ALL = {all_}",
                             [full if all_ else 1] * n + [0, 0, 0])
        if self.kind == "1p":
            # Reads between the writes do not count.
            await drv.cycle(inj=(rid, 3, 0))
            await self.phase("COUNT = 3 with reads between the writes", [1, 1, 1, 0, 0],
                             gaps=True, reads_between=True)
        # COUNT = 0 cancels what is left of a pending injection.
        await drv.cycle(inj=(rid, 6, 0))
        addrs = await self.phase("COUNT = 6 then cancelled", [1, 1], read=False)
        await drv.cycle(inj=(rid, 0, 0))
        await self.phase("after the cancel", [0, 0, 0, 0], exclude=addrs, extra=addrs)
        # Loads for every other RAM number: no arming ...
        for other in range(N_RAM_IDS):
            if other != rid:
                await drv.cycle(inj=(other, 5, 1))
        await self.phase("loads for the other RAM numbers", [0, 0, 0])
        # ... and no cancelling or changing of a pending injection.
        await drv.cycle(inj=(rid, 3, 0))
        await drv.cycle(inj=((rid + 1) % N_RAM_IDS, 0, 0))
        await drv.cycle(inj=((rid + 2) % N_RAM_IDS, 9, 1))
        await self.phase("pending injection through loads for other RAMs", [1, 1, 1, 0, 0])
        # A load in the cycle of a write takes effect from the next write: nothing pending ...
        await self.phase("load with a write, nothing pending", [0, 1, 1, 0],
                         loads={0: (rid, 2, 0)})
        # ... and with a pending one-shot ALL: that write is the pending one's.
        await drv.cycle(inj=(rid, 1, 1))
        await self.phase("load with a write, one ALL pending", [full, 1, 1, 0],
                         loads={0: (rid, 2, 0)})
        # The reset clears a pending injection.
        await drv.cycle(inj=(rid, 5, 1))
        await drv.reset()
        await self.phase("after a reset with an injection pending", [0, 0, 0])

        await self.read_back(self.rng.sample(sorted(drv.model.mem), len(drv.model.mem)),
                             "every word at the end")

    async def phase(self, what, expect, gaps=False, reads_between=False, read=True,
                    exclude=(), extra=(), loads=None):
        """Writes to len(expect) distinct words; write i must invert the parity bits
        expect[i] (the specification's value). loads: {i: inj} loaded in the cycle of write
        i. Then the words (and `extra`) are read back and checked by the driver."""
        drv = self.drv
        loads = loads or {}
        pool = [a for a in range(drv.depth) if a not in exclude]
        addrs = self.rng.sample(pool, len(expect))
        written = [a for a in drv.model.mem if a not in addrs]
        for i, (a, want) in enumerate(zip(addrs, expect)):
            rd = None
            if self.kind == "1r1w" and written and self.rng.random() < 0.5:
                rd = self.rng.choice(written)  # a read of another word in the same cycle
            flip = await drv.cycle(wr=(a, self.rand_data()), rd=rd, inj=loads.get(i))
            if flip != want:
                drv.errors.append(f"{what}: write {i}: the model inverts 0b{flip:b}, the "
                                  f"specification 0b{want:b}")
            if gaps and self.rng.random() < 0.5:
                await drv.cycle()
            if reads_between:
                await drv.cycle(rd=self.rng.choice(written or addrs[:i + 1]))
        if read:
            await self.read_back(list(addrs) + list(extra), what)
        return addrs

    async def read_back(self, addrs, what):
        drv = self.drv
        before = len(drv.errors)
        addrs = list(addrs)
        others = [a for a in range(drv.depth) if a not in addrs]
        for a in addrs:
            await drv.cycle(rd=a)
            # Held for a cycle without a read (or, single-port, through a write elsewhere).
            if self.kind == "1p" and others and self.rng.random() < 0.3:
                await drv.cycle(wr=(self.rng.choice(others), self.rand_data()))
            else:
                await drv.cycle()
        if len(drv.errors) > before:
            drv.errors[before] = f"[{what}] " + drv.errors[before]


for _scope, _kind in RAM_SCOPES:
    pyuvm.test()(type(f"RamInjectTest_{_scope}", (RamInjectTest,),
                      {"scope": _scope, "kind": _kind, "__module__": __name__}))
