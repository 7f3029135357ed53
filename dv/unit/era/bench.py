"""Unit bench of ers_era (erasure unit) in the enterprise, boot and wide
parameter sets."""

from pathlib import Path

from unit.lib.sources import BOOT, ENTERPRISE, ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_era_random", "test_era_edges", "test_era_full_rate", "test_era_reset",
         "test_era_stalls"]
# Written for the mutant table (dv/mutants/mutants.tsv): the build stall behind the hold register.
TESTS += ["test_era_hold_stall"]
SOURCES = unit_sources("era", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_era.sv"])

# The tests reach only the signals of tb_era: nothing inside the design is made public.
PUBLIC = "dv/unit/era/tb_era_public.vlt"

# Wide configuration: 32 lanes, four solvers, otherwise the enterprise figures.
WIDE = dict(ENTERPRISE, P=32, N_SOLVERS=4)

BENCHES = [
    {"name": "unit_era_enterprise", "toplevel": "tb_era", "sources": SOURCES,
     "parameters": ENTERPRISE, "module": TESTS, "seed": 21, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_era_boot", "toplevel": "tb_era", "sources": SOURCES,
     "parameters": BOOT, "module": TESTS, "seed": 22, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_era_wide", "toplevel": "tb_era", "sources": SOURCES,
     "parameters": WIDE, "module": TESTS, "seed": 23, "timeout_s": 1800,
     "public": [PUBLIC]},
]
