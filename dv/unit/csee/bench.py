"""Unit bench of ers_csee (Chien search and error evaluator) in the enterprise and boot sets."""

from pathlib import Path

from unit.lib.sources import BOOT, ENTERPRISE, ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_csee_random", "test_csee_roots", "test_csee_capacity", "test_csee_flags",
         "test_csee_full_rate", "test_csee_reset", "test_csee_dec_order",
         "test_csee_erasures"]
SOURCES = unit_sources("csee", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_csee.sv"])

# The tests reach only the signals of tb_csee: nothing inside the design is made public.
PUBLIC = "dv/unit/csee/tb_csee_public.vlt"

BENCHES = [
    {"name": "unit_csee_enterprise", "toplevel": "tb_csee", "sources": SOURCES,
     "parameters": ENTERPRISE, "module": TESTS, "seed": 41, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_csee_boot", "toplevel": "tb_csee", "sources": SOURCES,
     "parameters": BOOT, "module": TESTS, "seed": 42, "timeout_s": 1800,
     "public": [PUBLIC]},
]
