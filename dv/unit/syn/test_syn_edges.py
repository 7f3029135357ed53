"""ers_syn: directed cases. All-zero word; all-ones word; a single symbol at the first (n-1)
and last (0) positions and next to them; maximum symbol values; every lane erased (the flags
must not change the syndromes); random words that are not codewords. Each on every profile of
every table, with random stalls."""

import pyuvm

from model.rs_model import build_case, profile_sets
from syn_base_test import SynBaseTest


def word(prof, rx, era=()):
    """A received word with no known transmitted codeword (syndromes only)."""
    return build_case(prof, [0] * prof.n, rx, list(era), [], False, known=False)


@pyuvm.test()
class SynEdgesTest(SynBaseTest):
    async def body(self):
        rng = self.rng
        for set_name, rows in profile_sets(self.params.config).items():
            self.prof.load(rows)
            await self.engine.cycles(2)
            for pi in self.prof.valid_indices():
                prof = rows[pi]
                top = (1 << prof.m) - 1
                self.send_case(word(prof, [0] * prof.n), pi, desc="zero word")
                self.send_case(word(prof, [top] * prof.n), pi, desc="all ones")
                for pos in (prof.n - 1, 0, prof.n - 2, 1):
                    rx = [0] * prof.n
                    rx[pos] = top
                    self.send_case(word(prof, rx), pi, desc=f"single symbol at {pos}")
                rx = [rng.randrange(top + 1) for _ in range(prof.n)]
                self.send_case(word(prof, rx, range(prof.n)), pi, desc="every lane erased")
                for _ in range(2):
                    rx = [rng.randrange(top + 1) for _ in range(prof.n)]
                    self.send_case(word(prof, rx), pi, desc="random word")
            await self.drain()
