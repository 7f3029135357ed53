"""Unit tests of the common cells: FIFO, skid buffer, round-robin and weighted round-robin
arbiters, clock-domain-crossing handshake; and the reference model's cross-check against
reedsolo and galois, which needs no HDL and so shares this build. The RAM wrappers with parity
have a top level of their own, tb_ram (bench unit_cells_ram). All cell harnesses sit in one
top level, tb_cells, each instance with its own parameters, so the cells share one build; each
test drives one instance (the test name ends with the instance name)."""

from pathlib import Path

from unit.lib.sources import ROOT

HERE = Path(__file__).resolve().parent
RTL = ["ers_pkg.sv", "ers_fifo.sv", "ers_skid.sv", "ers_rr_arb.sv", "ers_wrr_arb.sv",
       "ers_sync2.sv", "ers_cdc_handshake.sv"]
CHECKERS = ["ers_chk_vr.sv", "ers_chk_fifo.sv", "ers_chk_onehot.sv"]
HARNESS = ["tb_fifo.sv", "tb_skid.sv", "tb_rr_arb.sv", "tb_wrr_arb.sv", "tb_cdc.sv",
           "tb_cells.sv"]
SOURCES = ([f"rtl/common/{name}" for name in RTL] + [f"dv/sva/{name}" for name in CHECKERS]
           + [str((HERE / name).relative_to(ROOT)) for name in HARNESS])
TESTS = ["test_fifo_fill_drain", "test_fifo_simultaneous", "test_fifo_random",
         "test_skid_full_rate", "test_skid_stall", "test_skid_random",
         "test_rr_rotation", "test_rr_random",
         "test_wrr_share", "test_wrr_turn", "test_wrr_drop", "test_wrr_random",
         "test_cdc_ratios", "test_model_libraries"]

BENCHES = [
    {"name": "unit_cells_common", "toplevel": "tb_cells", "sources": SOURCES, "module": TESTS,
     "seed": 51, "timeout_s": 600},
]

# The RAM wrappers with parity (ers_ram_par, ers_ram_1r1w, ers_ram_1p over the behavioural
# macro models): a top level of their own, tb_ram.
RAM_RTL = ["ers_pkg.sv", "ers_ram_par.sv", "ers_ram_rf_macro.sv", "ers_ram_sp_macro.sv",
           "ers_ram_1r1w.sv", "ers_ram_1p.sv"]
BENCHES += [
    {"name": "unit_cells_ram", "toplevel": "tb_ram",
     "sources": [f"rtl/common/{name}" for name in RAM_RTL]
     + [str((HERE / "tb_ram.sv").relative_to(ROOT))],
     "module": ["test_ram_par_cell", "test_ram_random", "test_ram_inject",
                "test_ram_no_parity"],
     "seed": 52, "timeout_s": 600},
]
