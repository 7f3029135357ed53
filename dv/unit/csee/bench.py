"""Unit bench of ers_csee (Chien search and error evaluator) in the enterprise, boot and wide
parameter sets."""

import re
from pathlib import Path

from unit.lib.sources import BOOT, ENTERPRISE, ROOT, unit_sources

HERE = Path(__file__).resolve().parent
TESTS = ["test_csee_random", "test_csee_roots", "test_csee_capacity", "test_csee_flags",
         "test_csee_full_rate", "test_csee_reset", "test_csee_dec_order",
         "test_csee_erasures", "test_csee_short_codes", "test_csee_flag_fifo",
         "test_csee_flag_parity", "test_csee_skip"]
SOURCES = unit_sources("csee", [ROOT / "dv/unit/lib/tb_prof_table.sv", HERE / "tb_csee.sv"])

# The tests reach only the signals of tb_csee: nothing inside the design is made public.
PUBLIC = "dv/unit/csee/tb_csee_public.vlt"

# N_SLOTS: codewords the erasure-flag FIFO holds (the configuration's codeword buffer slots).
# Wide: P = 32 with the enterprise T_MAX and profile count, four solvers, eight slots.
PARAMS = {"enterprise": dict(ENTERPRISE, N_SLOTS=4), "boot": dict(BOOT, N_SLOTS=2),
          "wide": dict(ENTERPRISE, P=32, N_SOLVERS=4, N_SLOTS=8)}


def unit_has_era_flags():
    """Whether the unit's port list has the erasure-flag port; a unit without it is built with
    the port tied off in the harness, and the tests that need it fail."""
    text = (ROOT / "rtl" / "csee" / "ers_csee.sv").read_text()
    start = text.find("module ers_csee")
    ports = text[start:text.find(");", start)]
    return re.search(r"\bera_flags\b", ports) is not None


BUILD_ARGS = [] if unit_has_era_flags() else ["+define+TB_CSEE_NO_ERA_FLAGS"]

BENCHES = [
    {"name": "unit_csee_enterprise", "toplevel": "tb_csee", "sources": SOURCES,
     "parameters": PARAMS["enterprise"], "module": TESTS, "seed": 41, "timeout_s": 1800,
     "public": [PUBLIC], "build_args": BUILD_ARGS},
    {"name": "unit_csee_boot", "toplevel": "tb_csee", "sources": SOURCES,
     "parameters": PARAMS["boot"], "module": TESTS, "seed": 42, "timeout_s": 1800,
     "public": [PUBLIC], "build_args": BUILD_ARGS},
    {"name": "unit_csee_wide", "toplevel": "tb_csee", "sources": SOURCES,
     "parameters": PARAMS["wide"], "module": TESTS, "seed": 43, "timeout_s": 2400,
     "public": [PUBLIC], "build_args": BUILD_ARGS},
]
