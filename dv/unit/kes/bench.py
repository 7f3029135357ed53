"""Unit bench of ers_kes_bank (key-equation solver bank) in the enterprise, boot and wide sets."""

from pathlib import Path

from unit.lib.sources import BOOT, ENTERPRISE, ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_kes_random", "test_kes_capacity", "test_kes_edges", "test_kes_every_e",
         "test_kes_full_rate", "test_kes_reset", "test_kes_cancel", "test_kes_skip",
         "test_kes_bank"]
SOURCES = unit_sources("kes", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_kes.sv"])

# The tests reach only the signals of tb_kes: nothing inside the design is made public.
PUBLIC = "dv/unit/kes/tb_kes_public.vlt"

# Wide configuration: 32 lanes, four solvers, otherwise the enterprise figures.
WIDE = dict(ENTERPRISE, P=32, N_SOLVERS=4)

BENCHES = [
    {"name": "unit_kes_enterprise", "toplevel": "tb_kes", "sources": SOURCES,
     "parameters": ENTERPRISE, "module": TESTS, "seed": 31, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_kes_boot", "toplevel": "tb_kes", "sources": SOURCES,
     "parameters": BOOT, "module": TESTS, "seed": 32, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_kes_wide", "toplevel": "tb_kes", "sources": SOURCES,
     "parameters": WIDE, "module": TESTS, "seed": 33, "timeout_s": 1800,
     "public": [PUBLIC]},
]
