"""Unit bench of ers_syn (syndrome computer) in the enterprise, boot and wide
parameter sets."""

from pathlib import Path

from unit.lib.sources import BOOT, ENTERPRISE, ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_syn_random", "test_syn_full_rate", "test_syn_edges", "test_syn_reset"]
SOURCES = unit_sources("syn", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_syn.sv"])

# The tests reach only the signals of tb_syn: nothing inside the design is made public.
PUBLIC = "dv/unit/syn/tb_syn_public.vlt"

# Wide configuration: 32 lanes, four solvers, otherwise the enterprise figures.
WIDE = dict(ENTERPRISE, P=32, N_SOLVERS=4)

BENCHES = [
    {"name": "unit_syn_enterprise", "toplevel": "tb_syn", "sources": SOURCES,
     "parameters": ENTERPRISE, "module": TESTS, "seed": 11, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_syn_boot", "toplevel": "tb_syn", "sources": SOURCES,
     "parameters": BOOT, "module": TESTS, "seed": 12, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_syn_wide", "toplevel": "tb_syn", "sources": SOURCES,
     "parameters": WIDE, "module": TESTS, "seed": 13, "timeout_s": 1800,
     "public": [PUBLIC]},
]
