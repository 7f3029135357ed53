"""Top-level cocotb test of the synthesized boot netlist of ers_top in Icarus.

The netlist is compiled with the platform's cell models where they lie and the simulation views
of the RAM macros (dv/gate/fake*.sv on the behavioural models of rtl/common), and tests of
dv/tests run on it through the same pyuvm environment (dv/env) as at RTL, with the boot
top-level benches' seed, so the same jobs: every destination byte, record and completion is
checked against the model. The bound SystemVerilog checkers of the RTL benches cannot bind into
a netlist: the tests run without them.

Initial state (--start): "random" (default) runs gate_init.py first, which gives every
flip-flop and RAM word of the netlist a random value at time 0, as hardware powers up and as
the RTL benches start; "x" leaves every register at X, where the four-state simulation of the
synthesized logic keeps registers without reset at X (gate_init.py says why).

Prints one line per test case and ends with "gate_top: PASS ..." or "gate_top: FAIL ..."; exits
non-zero unless every test case ran and passed. A missing netlist, cell model, tool or results
file, a build error, a crash or the wall-clock limit is a failure. --dump writes the ports of
ers_top (and of the scopes named by --dump-scope) to gate.vcd in the build folder.

  run_gate.py --netlist N --flow-home F --build DIR [--test tests.test_dec_single ...]
"""

import argparse
import glob
import os
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# The boot top-level benches' seed: the gate-level run draws the same jobs as the RTL run.
SEED = 12
CORE_NS = 2.0  # core_clk period of the environment (dv/env/clocks.py)
DEFAULT_TESTS = ["tests.test_dec_single"]
RAM_MODELS = ["rtl/common/ers_ram_rf_macro.sv", "rtl/common/ers_ram_sp_macro.sv"]


def cell_models(flow_home):
    cells = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    rvt = sorted(glob.glob(str(cells / "*RVT*.v")))
    empty = cells / "empty.v"
    if not rvt or not empty.exists():
        raise SystemExit(f"gate_top: FAIL, no ASAP7 RVT cell models or empty.v under {cells}")
    return [Path(p) for p in rvt] + [empty]


def sources(netlist, flow_home):
    # RAM views first: they carry no `timescale, so the command file's default (1 ns / 1 ps)
    # applies to them and to the netlist; the cell models bring their own.
    fakes = sorted((ROOT / "dv" / "gate").glob("fake*.sv"))
    return [ROOT / p for p in RAM_MODELS] + fakes + [Path(netlist)] + cell_models(flow_home)


def dumping_icarus(cocotb_runner):
    """cocotb's Icarus runner without its "-none" (which turns every $dumpfile off)."""

    class DumpIcarus(cocotb_runner.Icarus):
        def _test_command(self):
            return [[a for a in c if a != "-none"] for c in super()._test_command()]

    return DumpIcarus()


def child(opts):
    """Build and run in this process (a child of main, under its wall-clock limit)."""
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    # The runner hands this process's module path to the simulator's Python: dv/ on it makes
    # the tests and the environment (tests.*, env.*, model.*) importable.
    sys.path.insert(0, str(ROOT / "dv"))
    build_dir = Path(opts.build)
    build_dir.mkdir(parents=True, exist_ok=True)
    srcs = sources(opts.netlist, opts.flow_home)
    build_args = []
    sim = dumping_icarus(cocotb_runner) if opts.dump else cocotb_runner.get_runner("icarus")
    if opts.dump:
        # A second root that dumps the top's ports (and the scopes named) to a VCD file.
        dump = build_dir / "gate_dump.v"
        scopes = "".join(f"    $dumpvars(1, {s});\n" for s in ["ers_top"] + opts.dump_scope)
        dump.write_text("module gate_dump;\n  initial begin\n"
                        f"    $dumpfile(\"{build_dir / 'gate.vcd'}\");\n{scopes}"
                        "  end\nendmodule\n")
        srcs.append(dump)
        build_args = ["-s", "gate_dump"]
    sim.build(
        sources=srcs,
        build_args=build_args,
        hdl_toplevel="ers_top",
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=build_dir / "build.log",
    )
    modules = list(opts.test)
    env = {}
    if opts.start == "random":
        modules = ["gate_init"] + modules
        env = {"ERS_GATE_NETLIST": str(Path(opts.netlist).resolve()), "ERS_GATE_SEED": str(SEED)}
    sim.test(
        hdl_toplevel="ers_top",
        hdl_toplevel_lang="verilog",
        test_module=modules,
        extra_env=env,
        test_dir=ROOT / "dv" / "gate",
        build_dir=build_dir,
        seed=SEED,
        results_xml=str(build_dir / "results.xml"),
        log_file=build_dir / "run.log",
    )


def parse_results(xml, wanted):
    """(name, passed, core cycles) per test case; a selected module without a case fails."""
    results = []
    if not xml.exists():
        return [("gate_top", False, 0, "no results file")]
    seen = set()
    for suite in ET.parse(xml).getroot().iter("testsuite"):
        for case in suite.iter("testcase"):
            seen.add(case.get("classname"))
            props = {p.get("name"): p.get("value") for p in case.iter("property")}
            ns = float(props.get("sim_time_duration", 0.0))
            bad = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            msg = "skipped" if skipped else ("failed" if bad else "")
            results.append((f"{case.get('classname')}.{case.get('name')}", not bad and not skipped,
                            int(ns / CORE_NS), msg))
    for mod in wanted:
        if mod not in seen:
            results.append((mod, False, 0, "did not run"))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--build", required=True)
    parser.add_argument("--test", action="append", help="test module (default: %(default)s)")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit in s")
    parser.add_argument("--start", choices=["random", "x"], default="random",
                        help="initial state: random (gate_init.py, default) or X")
    parser.add_argument("--dump", action="store_true",
                        help="dump the ports of ers_top to gate.vcd in the build folder")
    parser.add_argument("--dump-scope", action="append", default=[],
                        help="also dump the signals of this scope (with --dump)")
    parser.add_argument("--child", action="store_true", help=argparse.SUPPRESS)
    opts = parser.parse_args()
    opts.test = opts.test or DEFAULT_TESTS
    if opts.child:
        child(opts)
        return 0
    if not Path(opts.netlist).is_file():
        print(f"gate_top: FAIL, no netlist {opts.netlist} (run make pnr)")
        return 1
    if not opts.flow_home:
        print("gate_top: FAIL, FLOW_HOME is not set (cell models)")
        return 1
    cell_models(opts.flow_home)
    build_dir = Path(opts.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    xml = build_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    cmd = [sys.executable, __file__, "--netlist", str(Path(opts.netlist).resolve()),
           "--flow-home", opts.flow_home, "--build", str(build_dir), "--start", opts.start,
           "--child"]
    if opts.dump:
        cmd.append("--dump")
    for scope in opts.dump_scope:
        cmd += ["--dump-scope", scope]
    for t in opts.test:
        cmd += ["--test", t]
    start = time.monotonic()
    # A session of its own, so that a time-out also ends the compiler or simulator it started.
    with open(build_dir / "runner.log", "w") as log:
        proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=opts.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            print(f"gate_top: FAIL, wall-clock limit of {opts.timeout} s reached "
                  f"(see {build_dir}/run.log)")
            return 1
    wall = time.monotonic() - start
    modules = (["gate_init"] if opts.start == "random" else []) + opts.test
    results = parse_results(xml, modules)
    if proc.returncode != 0 and not xml.exists():
        tail = (build_dir / "runner.log").read_text(errors="replace").strip().splitlines()[-3:]
        results = [("gate_top", False, 0, "did not run: " + " | ".join(tail))]
    for name, ok, cycles, msg in results:
        state = "PASS" if ok else "FAIL"
        print(f"gate_top: {state:4} {name} {cycles} core cycles {msg}".rstrip())
    passed = sum(1 for r in results if r[1])
    cycles = sum(r[2] for r in results)
    verdict = "PASS" if passed == len(results) else "FAIL"
    start = "a random start" if opts.start == "random" else "X"
    print(f"gate_top: {verdict}, {passed} of {len(results)} test cases passed on the netlist "
          f"from {start}, {cycles} core cycles simulated, {wall:.0f} s wall time")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
