"""Top-level testbench of ers_top: pyuvm on cocotb with Verilator, in both shipped
configurations, with the AXI4 and AXI4-Lite protocol checkers bound to its ports, the
register-bus checker and the valid/ready checker bound into every interface instance
(ers_if_bind.sv), and, for every unit in rtl/ers.f, the unit's own checker and bind file
(dv/sva/ers_<unit>_chk.sv, ers_<unit>_bind.sv) when they exist. The test modules are in
dv/tests, one test per file.

Each configuration is built once and runs as two or three benches on that build (the "build"
key of dv/run.py): <cfg>_regs (register tests only, run first), <cfg>_traffic (jobs through the
engine) and, in the enterprise configuration, <cfg>_perf (the targets table's throughput and
latency figures). "--only top_boot" runs every bench of the boot build; "--only
top_boot_regs" only its register tests. The wide configuration (next release) runs the cases
that the width changes on its own build: top_wide_main, top_wide_errors, top_wide_perf and
top_wide_dbg.
"""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def _units():
    units = []
    for line in (ROOT / "rtl" / "ers.f").read_text().splitlines():
        m = re.match(r"\s*(\w+)/ers_\w+\.sv", line.split("//")[0])
        if m and m.group(1) != "common" and m.group(1) not in units:
            units.append(m.group(1))
    return units


SVA = [
    "dv/sva/ers_chk_vr.sv",
    "dv/sva/ers_chk_fifo.sv",
    "dv/sva/ers_chk_credit.sv",
    "dv/sva/ers_chk_onehot.sv",
    "dv/sva/ers_chk_regbus.sv",
    "dv/sva/ers_chk_axi4.sv",
    "dv/sva/ers_chk_axil.sv",
    "dv/sva/ers_chk_parity.sv",
    "dv/sva/ers_top_bind.sv",
    "dv/sva/ers_if_bind.sv",
    "dv/sva/ers_common_bind.sv",
]
for _u in _units():
    for _f in (f"dv/sva/ers_{_u}_chk.sv", f"dv/sva/ers_{_u}_bind.sv"):
        if (ROOT / _f).exists():
            SVA.append(_f)
# The errata and decision merge in front of the codeword buffer has a checker of its own.
SVA += ["dv/sva/ers_cbuf_arb_chk.sv", "dv/sva/ers_cbuf_arb_bind.sv"]

REG_TESTS = [
    "tests.test_regs_global",
    "tests.test_regs_strobes",
    "tests.test_regs_clock_ratio",
    "tests.test_regs_queue",
    "tests.test_regs_profile",
    "tests.test_regs_irq_events",
    "tests.test_regs_irq_crossing",
]
# Byte strobes on every writable register, W1C bits under strobes.
REG_TESTS += [
    "tests.test_regs_byte_lanes",
]
# Write address and data in either order.
REG_TESTS += [
    "tests.test_regs_aw_w_order",
]
# Read-ahead allowance of the read pacing: PACE_CTRL and PACE_STATUS, with decode jobs at set
# memory read latencies.
REG_TESTS += [
    "tests.test_regs_pace",
]
# RAM parity: PAR_CAPTURE, PAR_INJ, ERR_CAUSE.PARITY and the PAR_ERR counters, through the
# trace RAM.
REG_TESTS += [
    "tests.test_regs_parity",
]
# Tests written for the mutant table (dv/mutants/mutants.tsv): each catches a planted bug that
# the other tests let through.
MUTANT_REG_TESTS = [
    "tests.test_regs_w1c_strobes",
]
REG_TESTS += MUTANT_REG_TESTS
# reg_rst alone: each access executed once, the first access after it answered with its own data.
REG_TESTS += [
    "tests.test_regs_reg_reset",
]
# reg_rst alone aimed at an access in flight: the dropped answer of an access already in the
# core domain.
REG_TESTS += [
    "tests.test_regs_reset_dropped",
]
TRAFFIC_TESTS = [
    "tests.test_desc_checks",
    "tests.test_enc_single",
    "tests.test_enc_jobs",
    "tests.test_enc_dec_mix",
    "tests.test_dec_single",
    "tests.test_dec_jobs",
    "tests.test_gf10_jobs",
    "tests.test_multi_queue",
    "tests.test_irq_cq",
    "tests.test_reset_traffic",
]
# Long stalls on every AXI channel with small, slowly consumed completion rings.
TRAFFIC_TESTS += [
    "tests.test_stress_stalls",
]
# Queue-manager features, AXI error responses, queue abort, profile rewrite in flight: a bench
# of their own (<cfg>_errors) on the same build.
ERROR_TESTS = [
    "tests.test_err_read",
    "tests.test_err_write",
    "tests.test_err_desc",
    "tests.test_err_combine_last",
    "tests.test_err_mid_burst",
    "tests.test_err_cpl_write",
    "tests.test_prof_rewrite",
    "tests.test_prof_wait",
    "tests.test_reg_core_reset",
    "tests.test_ring_wrap",
    "tests.test_doorbell_race",
    "tests.test_cq_credit",
    "tests.test_queue_interleave",
    "tests.test_burst_4k",
    "tests.test_reads_outstanding",
    "tests.test_reads_ahead_fixed",
    "tests.test_abort_inflight",
    "tests.test_abort_prefetch",
    "tests.test_err_random",
    "tests.test_desc_check_order",
    "tests.test_abort_solver",
    "tests.test_abort_solver_halt",
    "tests.test_abort_cq_full",
]
# Rebuild descriptors refused at dispatch: list too long, odd list address.
ERROR_TESTS += [
    "tests.test_rbd_desc_checks",
]
# Errors late in multi-codeword jobs: the write engine cut in every state of its channels.
ERROR_TESTS += [
    "tests.test_err_late",
]
# A write error in the middle of a 10-codeword job: the job cut at the error response.
ERROR_TESTS += [
    "tests.test_err_write_hang",
]
# Write errors in mid-job of the job kinds that read several streams, on a job's last data burst
# and on two of its bursts.
ERROR_TESTS += [
    "tests.test_err_write_kinds",
]
# Coverage of the datapath units: read errors with other streams still open.
DP_COVER_ERROR_TESTS = [
    "tests.test_err_stream_drain",
]
ERROR_TESTS += DP_COVER_ERROR_TESTS
# Codewords of a failed job: an abort and a read error in a 64-codeword decode job, every
# counter, the trace and the outputs against the monitor model.
ERROR_TESTS += [
    "tests.test_discard_abort",
    "tests.test_discard_read_error",
]
# A write error while the failed job's status records wait for the AW arbiter (B answered 20 to
# 40 cycles after WLAST): status beats always read from their burst buffer. Its check is a bound
# assertion, whose failure stops the bench's simulation: last, so that it stops no other test.
ERROR_TESTS += [
    "tests.test_err_status_bypass",
]
PERF_TESTS = [
    "tests.test_enc_perf",
    "tests.test_dec_perf",
]
# The test memory's fixed read latency, which the performance tests set, checked first.
PERF_TESTS.insert(0, "tests.test_mem_read_latency")
# Monitor, trace, error injection, halt and interrupt tests: a bench of their own on each
# build (top_<cfg>_dbg, added below), and the decode rate with the monitor running in the
# enterprise performance bench.
DBG_TESTS = [
    "tests.test_irq_coalesce",
    "tests.test_dbg_regs",
    "tests.test_dbg_counters",
    "tests.test_dbg_snapshot",
    "tests.test_dbg_trace_modes",
    "tests.test_dbg_trace_trigger",
    "tests.test_dbg_trace_drops",
    "tests.test_dbg_inject",
    "tests.test_dbg_halt",
    "tests.test_irq_error_halt",
]
# Profile constants read through the debug window.
DBG_TESTS += [
    "tests.test_dbg_prof_const",
    "tests.test_dbg_stalls",
]
# Error injection with the decode stream back-pressured to the packer (W and B stalled).
DBG_TESTS += [
    "tests.test_dbg_inject_stalls",
]
DBG_PERF_TESTS = [
    "tests.test_dbg_perf",
]
PERF_TESTS += DBG_PERF_TESTS

# Errors and erasures, puncturing, combine-and-decode, GF(2^10), paired solvers and random
# profiles: the <cfg>_decode bench on each build; their decode targets in <cfg>_perf.
DECODE_TESTS = [
    "tests.test_dec_erasures",
    "tests.test_dec_puncture",
    "tests.test_dec_combine",
    "tests.test_gf10_profiles",
    "tests.test_dec_paired_solvers",
    "tests.test_random_profiles",
]
# Coverage of the datapath units: short codewords back to back.
DP_COVER_TESTS = [
    "tests.test_dec_short_codewords",
]
DECODE_TESTS += DP_COVER_TESTS
MUTANT_DECODE_TESTS = [
    "tests.test_dec_puncture_one_beat",
]
DECODE_TESTS += MUTANT_DECODE_TESTS
# Combine-and-decode under the strict vote of the descriptor flag and the majority vote.
DECODE_TESTS += [
    "tests.test_dec_combine_strict",
]
DEC_PERF_TESTS = [
    "tests.test_dec_perf_gf10",
    "tests.test_combine_perf",
]
PERF_TESTS = PERF_TESTS + DEC_PERF_TESTS
# Job rate of one-codeword decode jobs on every queue (a measurement, not a target).
PERF_TESTS += [
    "tests.test_dec_job_rate",
]
# The decode and encode targets for the first job after the memory's read latency rises.
PERF_TESTS += [
    "tests.test_dec_perf_lat_rise",
    "tests.test_enc_perf_lat_rise",
]
# The decode targets at a memory read latency that AXI_MAX_RD bursts cover (192 cycles).
PERF_TESTS += [
    "tests.test_dec_perf_lat_cover",
]

# Rebuild path (Architecture, "Rebuild path"): erasure-only rebuild jobs from a position list,
# their fallback to the errors-and-erasures path, bad lists, errors and abort, counters and
# trace; the <cfg>_rebuild bench on each build; its targets in <cfg>_perf.
REBUILD_TESTS = [
    "tests.test_rbd_positions",
    "tests.test_rbd_puncture",
    "tests.test_rbd_fallback",
    "tests.test_rbd_full",
    "tests.test_rbd_bad_list",
    "tests.test_rbd_mix",
    "tests.test_rbd_abort",
    "tests.test_rbd_read_errors",
    "tests.test_rbd_counters",
]
RBD_PERF_TESTS = [
    "tests.test_rbd_perf",
    "tests.test_rbd_perf_223",
    "tests.test_rbd_perf_gf10",
]
PERF_TESTS += RBD_PERF_TESTS
# The rebuild latency target with the position list across a 4 KB boundary.
PERF_TESTS += [
    "tests.test_rbd_list_4k",
]

# RAM parity (Architecture, "RAM parity"): an injected parity error in each RAM, in two RAMs of
# one job, in the last codeword, during an abort, and the injection's cancel; small jobs (a few
# seconds of simulation each in either configuration), so every case runs in both.
PAR_TESTS = [
    "tests.test_par_inj_cancel",
    "tests.test_par_rob_data",
    "tests.test_par_rob_desc",
    "tests.test_par_wbuf_data",
    "tests.test_par_wbuf_rec",
    "tests.test_par_wbuf_cpl",
    "tests.test_par_cpl_partial",
    "tests.test_par_cbuf",
    "tests.test_par_errata",
    "tests.test_par_eflags",
    "tests.test_par_prefetch",
    "tests.test_par_prefetch_all",
    "tests.test_par_trace",
    "tests.test_par_two_rams",
    "tests.test_par_last_cw",
    "tests.test_par_abort",
]
PAR_TESTS = {"boot": PAR_TESTS, "enterprise": PAR_TESTS}


def _benches(cfg, seed, perf):
    # The tests reach only the ports of ers_top: the build makes nothing else public.
    base = {"toplevel": "ers_top", "sources": [f"rtl/cfg/{cfg}.f"] + SVA, "seed": seed,
            "build": f"top_{cfg}", "public": ["dv/top/ers_top_public.vlt"]}
    # Wall-clock limits: the first bench of a build includes the Verilator build of ers_top
    # (about six minutes for enterprise on a loaded two-core machine).
    out = [dict(base, name=f"top_{cfg}_regs", module=REG_TESTS, timeout_s=1800),
           dict(base, name=f"top_{cfg}_traffic", module=TRAFFIC_TESTS + PAR_TESTS[cfg],
                timeout_s=2400)]
    # The performance bench alone (--only top_enterprise_perf) is the first bench of its build:
    # its simulation takes about 3 minutes on a loaded machine, the build 6 to 18 minutes; the
    # rebuild targets add three 64-codeword jobs.
    if perf:
        out.append(dict(base, name=f"top_{cfg}_perf", module=PERF_TESTS, timeout_s=2100))
    # About 2,500 s for the error tests at today's enterprise simulation speed.
    out.append(dict(base, name=f"top_{cfg}_errors", module=ERROR_TESTS, timeout_s=4800))
    return out


# The wide configuration (next release): the cases that cover what the width changes (test
# plan, "Wide configuration": the gearbox, lane masks, burst cutting at 256 bits, the solver
# bank at four), on a build of its own: top_wide_main (jobs through the engine, rebuild jobs),
# top_wide_errors (AXI errors, abort, RAM parity), top_wide_perf (the wide targets) and
# top_wide_dbg (registers and monitor). The lists and the test plan's section name the same
# cases.
WIDE_MAIN_TESTS = [
    "tests.test_desc_checks",
    "tests.test_dec_single",
    "tests.test_enc_single",
    "tests.test_dec_jobs",
    # Decode, encode and combine-and-decode over every queue, both fields interleaved.
    "tests.test_queue_ops_mix",
    "tests.test_dec_combine",
    # Erasures up to and past n-k; punctured and shortened profiles; one-beat codewords
    # (n <= 32: front pad and punctured lanes in one beat).
    "tests.test_dec_erasures",
    "tests.test_dec_puncture",
    "tests.test_dec_short_codewords",
    # GF(2^10): the gearbox from 256-bit beats to 32 lanes of 10 bits.
    "tests.test_gf10_jobs",
    "tests.test_gf10_profiles",
    # The solver bank at four: t = 16 codewords with erasure-overflow codewords between them,
    # and back-to-back t = 16 codewords with every solver busy and the write channel stalled.
    "tests.test_dec_paired_solvers",
    "tests.test_dec_solver_bank",
    # Burst cutting at 256 bits: 16-beat bursts of 512 bytes against 4 KB boundaries.
    "tests.test_burst_4k",
    # Rebuild path: lists read in 256-bit beats, positions in rows of 32 lanes; e = n-k at the
    # highest and lowest positions and e = 0; fallback to the errors-and-erasures path.
    "tests.test_rbd_full",
    "tests.test_rbd_fallback",
]
# SLVERR and DECERR on the read streams and the write channels, and a queue abort.
WIDE_ERROR_TESTS = [
    "tests.test_err_read",
    "tests.test_err_write",
    "tests.test_err_write_hang",
    "tests.test_err_write_kinds",
    "tests.test_abort_inflight",
]
# RAM parity, one injection in each RAM whose word the width changes: the reorder buffer
# (256-bit beats), the write burst buffer's data and record channels (256-bit beats), its
# completion channel (an entry half a beat, at byte 0 or 16, the failing byte in either half),
# the codeword buffer and errata store (rows of 32 lanes), the Chien erasure flags (2P+1 bits)
# and the descriptor prefetch (one descriptor a beat, no assembly register).
WIDE_ERROR_TESTS += [
    "tests.test_par_rob_data",
    "tests.test_par_wbuf_data",
    "tests.test_par_wbuf_rec",
    "tests.test_par_cpl_partial",
    "tests.test_par_cbuf",
    "tests.test_par_errata",
    "tests.test_par_eflags",
    "tests.test_par_prefetch",
]
# The wide targets (env/perf.py TARGETS["wide"]), measured as in enterprise.
WIDE_PERF_TESTS = [
    "tests.test_mem_read_latency",
    "tests.test_dec_perf",
    "tests.test_dec_perf_223",
    "tests.test_enc_perf",
    "tests.test_dec_perf_gf10",
    "tests.test_combine_perf",
    # Rebuild of RS(255,223) with 32 erased positions (every lane of the value array).
    "tests.test_rbd_perf_223",
]
# Registers and the monitor (top_wide_dbg): CONFIG0/1 and the global registers; the monitor
# map (INJ_LANES of 32 bits) and the profile constants of 32 lanes in the debug window; the
# trace trigger and readout; error injection over 32 lanes; halt-on-failure readout of the
# syndromes, locator and evaluator at T_MAX = 16.
WIDE_DBG_TESTS = [
    "tests.test_regs_global",
    "tests.test_dbg_regs",
    "tests.test_dbg_prof_const",
    "tests.test_dbg_trace_trigger",
    "tests.test_dbg_inject",
    "tests.test_dbg_halt",
]


def _wide_benches(seed):
    base = {"toplevel": "ers_top", "sources": ["rtl/cfg/wide.f"] + SVA, "seed": seed,
            "build": "top_wide", "public": ["dv/top/ers_top_public.vlt"]}
    return [dict(base, name="top_wide_main", module=WIDE_MAIN_TESTS, timeout_s=3600),
            dict(base, name="top_wide_perf", module=WIDE_PERF_TESTS, timeout_s=2400),
            dict(base, name="top_wide_errors", module=WIDE_ERROR_TESTS, timeout_s=2400),
            dict(base, name="top_wide_dbg", module=WIDE_DBG_TESTS, timeout_s=1800)]


BENCHES = _benches("enterprise", 11, True) + _benches("boot", 12, False) + _wide_benches(14) + [
    {
        # Checks that need no simulation of the engine (register header against the packages,
        # the C driver's build and formats, the reference model against reedsolo and galois).
        # cocotb needs an HDL top level; a common cell carries them.
        "name": "top_static",
        "toplevel": "ers_sync2",
        "sources": ["rtl/common/ers_sync2.sv"],
        "module": ["tests.test_static_regmap", "tests.test_static_sw_driver",
                   "tests.test_static_model"],
        "seed": 13,
        "timeout_s": 600,
    },
]

# The <cfg>_decode benches, after the other benches of their build.
BENCHES += [dict(b, name=b["name"].replace("_traffic", "_decode"), module=DECODE_TESTS,
                 timeout_s=3000)
            for b in list(BENCHES) if b["name"].endswith("_traffic")]

# The rebuild bench of each configuration, on the configuration's build.
BENCHES += [dict(b, name=b["name"].replace("_traffic", "_rebuild"), module=REBUILD_TESTS,
                 timeout_s=3000) for b in BENCHES if b["name"].endswith("_traffic")]

# The monitor bench of each configuration, on the configuration's build, after its others.
BENCHES += [dict(b, name=b["name"].replace("_traffic", "_dbg"), module=DBG_TESTS,
                 timeout_s=3000) for b in BENCHES if b["name"].endswith("_traffic")]
next(b for b in BENCHES if b["name"] == "top_static")["module"].append(
    "tests.test_static_dbg_model")
next(b for b in BENCHES if b["name"] == "top_static")["module"].append(
    "tests.test_static_discard_model")

# The static bench's carrier cell is never clocked (its tests need no simulation of the
# engine): it is built without line coverage, so that an instance no test exercises does not
# count against the cell in the RTL coverage figure (the common-cell bench tests the cell).
next(b for b in BENCHES if b["name"] == "top_static").setdefault("build_args", []).append(
    "--no-coverage-line")
