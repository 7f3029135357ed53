"""Unit bench of ers_syn (syndrome computer) in the enterprise and boot parameter sets."""

from pathlib import Path

from unit.lib.sources import BOOT, ENTERPRISE, ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_syn_random", "test_syn_full_rate", "test_syn_edges", "test_syn_reset"]
SOURCES = unit_sources("syn", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_syn.sv"])

# The tests reach only the signals of tb_syn: nothing inside the design is made public.
PUBLIC = "dv/unit/syn/tb_syn_public.vlt"

BENCHES = [
    {"name": "unit_syn_enterprise", "toplevel": "tb_syn", "sources": SOURCES,
     "parameters": ENTERPRISE, "module": TESTS, "seed": 11, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_syn_boot", "toplevel": "tb_syn", "sources": SOURCES,
     "parameters": BOOT, "module": TESTS, "seed": 12, "timeout_s": 1800,
     "public": [PUBLIC]},
]
