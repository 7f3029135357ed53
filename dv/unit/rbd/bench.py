"""Unit bench of ers_rbd (rebuild unit) in the enterprise, boot and wide parameter sets.

Sources: the committed file list (rtl/ers.f), the files of rtl/rbd/ not yet listed there (by
glob), the generic protocol checkers and the unit's bound checkers (dv/sva/ers_rbd*_chk.sv,
ers_rbd*_bind.sv) when they exist, and the harness.
"""

from pathlib import Path

from unit.lib.sources import ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_rbd_every_e", "test_rbd_fallback", "test_rbd_unchecked", "test_rbd_empty",
         "test_rbd_bad_list", "test_rbd_interleave", "test_rbd_discard", "test_rbd_jobs",
         "test_rbd_reset", "test_rbd_full_rate", "test_rbd_perf"]
SOURCES = unit_sources("rbd", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_rbd.sv"])

# The tests reach only the signals of tb_rbd: nothing inside the design is made public.
PUBLIC = "dv/unit/rbd/tb_rbd_public.vlt"

# Position-list entries per transfer: AXI data width / 16 (128, 32 and 256 bits).
ENTERPRISE = {"P": 16, "T_MAX": 16, "N_PROFILES": 8, "NL": 8}
BOOT = {"P": 4, "T_MAX": 4, "N_PROFILES": 2, "NL": 2}
WIDE = {"P": 32, "T_MAX": 16, "N_PROFILES": 8, "NL": 16}

BENCHES = [
    {"name": "unit_rbd_enterprise", "toplevel": "tb_rbd", "sources": SOURCES,
     "parameters": ENTERPRISE, "module": TESTS, "seed": 41, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_rbd_boot", "toplevel": "tb_rbd", "sources": SOURCES,
     "parameters": BOOT, "module": TESTS, "seed": 42, "timeout_s": 1800,
     "public": [PUBLIC]},
    {"name": "unit_rbd_wide", "toplevel": "tb_rbd", "sources": SOURCES,
     "parameters": WIDE, "module": TESTS, "seed": 43, "timeout_s": 1800,
     "public": [PUBLIC]},
]
