"""Build and run every cocotb testbench of the project with Verilator; print one line per test
case and end with "N passed, N failed".

A testbench is a folder with a bench.py that defines BENCHES, a list of dicts:
  name        unique name, also the build folder
  toplevel    HDL top module
  sources     list of source files or .f lists (paths relative to the repository)
  parameters  dict of top-level parameters (optional)
  module      Python test module in the bench folder
  seed        fixed seed (optional, default 1)
  timeout_s   wall-clock limit of the run (optional, default 600); exceeding it fails the bench
  build       build folder shared with other benches of the same sources (optional, default
              the name): such benches run one after another on one build, each with its own
              results file and log
  build_args  extra Verilator arguments of the bench (optional), after the common ones
  public      what the Python side may reach (optional, default "all"): "all" is cocotb's
              default (--public-flat-rw, every signal of the design); else a list of Verilator
              configuration files (paths relative to the repository) whose public_flat_rw
              lines name the only signals made visible, which lets Verilator optimise the rest
              of the design and makes a large design many times faster; the environment
              variable ERS_PUBLIC=all forces "all" (for debugging with internal signals)
Benches run in parallel up to -j (default: the machine's cores, at most 8); the benches of one
build run one after another.
Every bench is built with Verilator's line coverage (--coverage-line: statements and the
branches of every if and case) and writes build/sim/<build>/coverage_<bench>.dat, which `make
coverage` merges. "--test NAME" runs only the test cases of that name (regular expression) in
the selected benches; it is what the mutant runner uses, with "--quick": a build without line
coverage and with the C++ model compiled at -O1, which costs a fraction of the default build's
compile time (same RTL, same Verilator optimisation, same assertions).
Tests named in dv/known_failures.txt are reported as known failures (listed in the known-issues
list of the documentation); they count as failed in the summary but do not fail the run.
"""

import argparse
import concurrent.futures
import importlib.util
import os
import signal
import subprocess
import sys
import threading
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import Verilator, get_runner

ROOT = Path(__file__).resolve().parent.parent
SIM_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
    "--coverage-line",
]


def load_benches():
    benches = []
    for path in sorted(ROOT.glob("dv/**/bench.py")):
        spec = importlib.util.spec_from_file_location(f"bench_{len(benches)}", path)
        mod = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(mod)
        for bench in mod.BENCHES:
            benches.append(dict(bench, dir=path.parent))
    return benches


def source_args(sources):
    args, files = [], []
    for src in sources:
        path = ROOT / src
        if path.suffix == ".f":
            args += ["-F", str(path)]
        else:
            files.append(path)
    return args, files


class ChosenPublicVerilator(Verilator):
    """cocotb's Verilator runner without --public-flat-rw: only what the bench's configuration
    files make public is visible through VPI."""

    def _build_command(self):
        cmds = super()._build_command()
        cmds[0] = [arg for arg in cmds[0] if arg != "--public-flat-rw"]
        return cmds


def bench_files(bench, build_root):
    """Build folder, results file and log of a bench."""
    name = bench["name"]
    build_dir = build_root / "sim" / bench.get("build", name)
    if bench.get("build", name) == name:
        return build_dir, build_dir / "results.xml", build_dir / "run.log"
    return build_dir, build_dir / f"results_{name}.xml", build_dir / f"run_{name}.log"


QUICK_ARGS = ["-CFLAGS", "-O1"]


def build_and_test(bench, build_root, test_filter=None, quick=False):
    """Build and run one bench in this process (the child of run_bench)."""
    build_dir, xml, log = bench_files(bench, build_root)
    cov = build_dir / f"coverage_{bench['name']}.dat"
    if cov.exists():
        cov.unlink()
    build_dir.mkdir(parents=True, exist_ok=True)
    args, files = source_args(bench["sources"])
    sim_args = SIM_ARGS
    cov_plusargs = [f"+verilator+coverage+file+{cov}"]
    if quick:
        sim_args = [a for a in SIM_ARGS if a != "--coverage-line"] + QUICK_ARGS
        cov_plusargs = []
    public = os.environ.get("ERS_PUBLIC") or bench.get("public", "all")
    if public == "all":
        runner, public_args = get_runner("verilator"), []
    else:
        runner, public_args = ChosenPublicVerilator(), [str(ROOT / f) for f in public]
    runner.build(
        sources=files,
        hdl_toplevel=bench["toplevel"],
        build_args=sim_args + bench.get("build_args", []) + public_args + args,
        parameters=bench.get("parameters", {}),
        build_dir=build_dir,
        log_file=build_dir / "build.log",
    )
    runner.test(
        hdl_toplevel=bench["toplevel"],
        hdl_toplevel_lang="verilog",
        test_module=bench["module"],
        test_dir=bench["dir"],
        build_dir=build_dir,
        seed=bench.get("seed", 1),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{bench.get('seed', 1)}"]
        + cov_plusargs,
        test_filter=test_filter,
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(bench["dir"])])},
        results_xml=str(xml),
        log_file=log,
    )


def run_bench(bench, build_root, test_filter=None, quick=False):
    """Build and run one bench in a child process under its wall-clock limit; return a list of
    (test name, passed, message). A build error, crash or time-out fails the bench."""
    name = bench["name"]
    _, xml, _ = bench_files(bench, build_root)
    if xml.exists():
        xml.unlink()
    cmd = [sys.executable, __file__, "--build", str(build_root), "--child", name]
    if test_filter:
        cmd += ["--test", test_filter]
    if quick:
        cmd.append("--quick")
    # The child runs in a session of its own, so that a time-out ends the build or the
    # simulator it started too, not only the child.
    proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                            start_new_session=True)
    try:
        out, err = proc.communicate(timeout=bench.get("timeout_s", 600))
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return [(name, False, "wall-clock time-out")]
    if proc.returncode != 0 and not xml.exists():
        tail = (out + err).strip().splitlines()[-3:]
        return [(name, False, "bench did not run: " + " | ".join(tail))]
    return parse_results(name, xml)


def parse_results(name, xml):
    if not xml.exists():
        return [(name, False, "no results file")]
    results = []
    for case in ET.parse(xml).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        msg = "skipped" if skipped else ("" if not failed else "failed")
        results.append((f"{name}.{case.get('name')}", not failed and not skipped, msg))
    if not results:
        results.append((name, False, "no test cases ran"))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", action="append", help="run benches whose name contains this")
    parser.add_argument("-j", type=int, default=min(8, os.cpu_count() or 2))
    parser.add_argument("--test", help="run only the test cases matching this expression")
    parser.add_argument("--quick", action="store_true",
                        help="build without line coverage, C++ at -O1 (mutant runs)")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    opts = parser.parse_args()
    build_root = Path(opts.build).resolve()
    if opts.child:
        bench = next(b for b in load_benches() if b["name"] == opts.child)
        build_and_test(bench, build_root, opts.test, opts.quick)
        return 0
    known_file = ROOT / "dv" / "known_failures.txt"
    known = set()
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                known.add(line)
    benches = load_benches()
    if opts.only:
        benches = [b for b in benches if any(o in b["name"] for o in opts.only)]
    if not benches:
        print("no testbench selected")
        print("0 passed, 1 failed")
        return 1
    groups = {}
    for b in benches:
        groups.setdefault(b.get("build", b["name"]), []).append(b)
    results = []
    lock = threading.Lock()

    def run_group(group):
        """Benches of one build folder, one after another (the first one builds)."""
        for b in group:
            for name, ok, msg in run_bench(b, build_root, opts.test, opts.quick):
                with lock:
                    results.append((name, ok, msg))
                    state = "PASS" if ok else ("FAIL (known)" if name in known else "FAIL")
                    print(f"{state:13} {name} {msg}".rstrip(), flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.j) as pool:
        for fut in [pool.submit(run_group, g) for g in groups.values()]:
            fut.result()
    passed = sum(1 for _, ok, _ in results if ok)
    failed = [n for n, ok, _ in results if not ok]
    unexpected = [n for n in failed if n not in known]
    if failed:
        print(f"known failures: {len(failed) - len(unexpected)}, new failures: {len(unexpected)}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
