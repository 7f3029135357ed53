"""Base test of the datapath unit benches (pyuvm).

Builds the cycle engine on cocotb.top, reads the harness parameters and runs the body of the
test between the start-up reset and a drain with a cycle watchdog. The test fails in the check
phase on any error of the engine (watchdog, unregistered outputs) or of a scoreboard. Latency
and throughput figures are logged as lines starting with "FIGURE".
"""

import cocotb
from pyuvm import uvm_test

from model.rs_model import pack_ctx, use_galois
from unit.lib.bench_params import BenchParams
from unit.lib.cycle_engine import CycleEngine, make_rng


class Scope:
    """The handles of one harness instance in a shared top level: attribute x is the top's
    signal <prefix>x (the common-cell benches share one build this way)."""

    def __init__(self, top, prefix):
        self._top = top
        self._prefix = prefix
        self._log = top._log

    def __getattr__(self, name):
        return getattr(self._top, self._prefix + name)


def scoped(cls, scope):
    """A subclass of test class cls that drives the harness instance named scope; register it
    with pyuvm.test() at module level of the test file."""
    return type(f"{cls.__name__}_{scope}", (cls,), {"scope": scope, "__module__": cls.__module__})


class UnitTestBase(uvm_test):
    # Seconds of wall clock are not limited here; run.py enforces the bench time-out.
    drain_limit = 20000
    # Harness instance in a shared top level (see Scope); empty: the top level itself.
    scope = ""

    def build_phase(self):
        # Codewords from reedsolo with the model's own checks; galois is the model's
        # cross-check in its own test (test_model_libraries), not repeated in every bench.
        use_galois(False)
        self.dut = Scope(cocotb.top, self.scope + "_") if self.scope else cocotb.top
        self.params = self.read_params()
        seed = cocotb.RANDOM_SEED
        self.rng = make_rng(seed, type(self).__name__)
        self.engine = CycleEngine(self.dut, self.rng, log=self.logger)
        self.cw_counter = 0
        self.scoreboards = []
        self.figures = []
        self.build_env()

    def read_params(self):
        return BenchParams.from_dut(self.dut)

    def build_env(self):
        """Create agents and scoreboards (subclasses)."""

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.engine.start()
            await self.body()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def next_ctx(self, prof_idx, discard=None, last_cw=None):
        """A fresh codeword context: unique codeword index, random slot and flags."""
        rng = self.rng
        self.cw_counter = (self.cw_counter + 1) & 0xFFFF
        if discard is None:
            discard = 1 if rng.random() < 0.05 else 0
        if last_cw is None:
            last_cw = 1 if rng.random() < 0.2 else 0
        ctx = pack_ctx(rng.randrange(4), self.cw_counter, prof_idx, discard, last_cw)
        return ctx

    async def drain(self, limit=None):
        """Wait until every scoreboard has all its outputs (watchdog), then a quiet period in
        which no further output may appear."""
        limit = limit or self.drain_limit
        sources = [a for a in self.engine.agents if hasattr(a, "idle")]
        await self.engine.wait_until(
            lambda: all(src.idle() for src in sources) and
            all(sb.pending() == 0 for sb in self.scoreboards), limit, "all expected outputs")
        await self.engine.cycles(50)

    def figure(self, text):
        self.figures.append(text)
        self.logger.info("FIGURE " + text)

    def check_phase(self):
        errors = list(self.engine.errors)
        for sb in self.scoreboards:
            errors += sb.final_errors()
        if errors:
            kinds = {}
            for sb in self.scoreboards:
                if sb.errors:
                    kinds[sb.get_name()] = len(sb.errors)
            if self.engine.errors:
                kinds["engine"] = len(self.engine.errors)
            raise AssertionError(f"{len(errors)} errors {kinds}, first: {errors[0]}")
