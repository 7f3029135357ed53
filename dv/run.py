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
Up to -j processes run at once (default: the cores this process may run on, its CPU affinity as
taskset sets it, at most 8). Each build folder is built once, by its first bench (the build
counts against that bench's wall-clock limit); once it is built, the benches of that build run
side by side, each in its own simulator process. A build that fails or times out fails its
bench, and the next bench of the build builds again (as each bench would on its own). The
builds and runs start longest expected first (EXPECTED_S: two-core figures; a bench not in it
is estimated from its wall-clock limit), so that the long top-level builds and the long
benches behind them start early and the short unit benches fill the end of the run. The C++
compile of a build runs under make -j with the cores this process may run on (at most 4), and
through ccache where it is installed (OPT_MAIN, compile_env); a build whose benches simulate for
seconds only compiles its model at -O0 (OPT_SHORT, SHORT_RUN_S). The simulator processes run
galois' numba code at LLVM -O0 (NUMBA_OPT).
Every bench is built with Verilator's line coverage (--coverage-line: statements and the
branches of every if and case) and writes build/sim/<build>/coverage_<bench>.dat, which `make
coverage` merges. "--test NAME" runs only the test cases of that name (regular expression) in
the selected benches; it is what the mutant runner uses, with "--quick": a build without line
coverage and with the C++ model compiled at -O0, which costs a fraction of the default build's
compile time (same RTL, same Verilator optimisation, same assertions; OPT_QUICK).
Tests named in dv/known_failures.txt are reported as known failures (listed in the known-issues
list of the documentation); they count as failed in the summary but do not fail the run.
"""

import argparse
import heapq
import importlib.util
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import Verilator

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


def source_args(sources, rel_to=None):
    """Verilator arguments of a bench's file lists (-F) and its other source files; with rel_to
    (a quick build: its build folder, where Verilator runs), each path relative to that
    folder."""
    args, files = [], []
    for src in sources:
        path = ROOT / src
        if rel_to is not None:
            path = Path(os.path.relpath(path, rel_to))
        if path.suffix == ".f":
            args += ["-F", str(path)]
        else:
            files.append(path)
    return args, files


def cores():
    """Cores this process may run on: its CPU affinity (taskset, a container's CPU set), which
    os.cpu_count() and multiprocessing.cpu_count() ignore."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


# C++ optimisation of the model (make variables of Verilator's verilated.mk): its per-cycle
# code ("fast") at -O1, which compiled the boot top level in about four fifths of the CPU time
# of Verilator's default -Os and simulated as fast; its one-off construction and initial code
# ("slow") at Verilator's default (no -O, i.e. -O0); the Verilator runtime at -Os. A quick build
# compiles the model at -O0: about 60 % of the CPU time of -O1, while its one test case took up
# to 1.6 times as long to simulate, which the mutant run's builds more than pay for.
# A build whose benches together are expected to simulate for at most SHORT_RUN_S seconds
# (EXPECTED_S: the era and syndrome unit benches, the kes unit's boot bench, the RAM cells)
# compiles its per-cycle code at -O0 as well (OPT_SHORT), with line coverage like every other
# build and the runtime as OPT_MAIN's: the wide syndrome unit's build took 139 s of CPU time
# instead of 187 s, the enterprise era unit's 88 s instead of 100 s, for runs of a few seconds.
OPT_MAIN = ["OPT_FAST=-O1"]
OPT_SHORT = ["OPT_FAST=-O0"]
OPT_QUICK = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
SHORT_RUN_S = 20


# LLVM optimisation level of the functions that numba compiles for galois in each simulator
# process (galois compiles its field arithmetic and Reed-Solomon decoder for each field on first
# use; the reference models cross-check against it). At numba's default (3) this took about 49 s
# of CPU time for GF(2^8) and GF(2^10) in a fresh process, at 0 about 31 s, the decode of a
# codeword then 6 ms instead of 3 ms: integer arithmetic, the same results. It is paid once by
# every top-level bench and every top-level mutant.
NUMBA_OPT = "0"


class ErsVerilator(Verilator):
    """cocotb's Verilator runner, its C++ compile under make -j with the cores this process may
    run on (cocotb takes the machine's, at most 4) and the optimisation levels of OPT_MAIN or
    OPT_QUICK; with public="chosen", without --public-flat-rw: only what the bench's
    configuration files make public is visible through VPI."""

    def __init__(self, public_all=True, make_vars=()):
        super().__init__()
        self.public_all = public_all
        self.make_vars = list(make_vars)

    def _build_command(self):
        cmds = super()._build_command()
        if not self.public_all:
            cmds[0] = [arg for arg in cmds[0] if arg != "--public-flat-rw"]
        make = cmds[1]
        make[make.index("-j") + 1] = str(min(4, cores()))
        make += self.make_vars
        return cmds


def bench_files(bench, build_root):
    """Build folder, results file and log of a bench."""
    name = bench["name"]
    build_dir = build_root / "sim" / bench.get("build", name)
    if bench.get("build", name) == name:
        return build_dir, build_dir / "results.xml", build_dir / "run.log"
    return build_dir, build_dir / f"results_{name}.xml", build_dir / f"run_{name}.log"


def make_runner(bench, quick=False, rel_to=None, short=False):
    """cocotb runner of a bench (OPT_QUICK for a quick build, OPT_SHORT for a short one, else
    OPT_MAIN) and the Verilator configuration files of what it makes public (relative to rel_to
    where given, as in source_args)."""
    make_vars = OPT_QUICK if quick else (OPT_SHORT if short else OPT_MAIN)
    public = os.environ.get("ERS_PUBLIC") or bench.get("public", "all")
    if public == "all":
        return ErsVerilator(make_vars=make_vars), []
    files = [ROOT / f for f in public]
    if rel_to is not None:
        files = [os.path.relpath(f, rel_to) for f in files]
    return ErsVerilator(public_all=False, make_vars=make_vars), [str(f) for f in files]


def compile_env(build_root):
    """Compiles through ccache where it is installed (cache in the build folder), so that the
    Verilator runtime, the same for every build of one kind, is compiled once, and an unchanged
    part of a model once; an OBJCACHE already set (the mutant run's) is kept."""
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ.update({"OBJCACHE": "ccache", "CCACHE_DIR": str(build_root / "ccache"),
                       "CCACHE_BASEDIR": str(build_root), "CCACHE_NOHASHDIR": "1"})


def build(bench, build_root, quick=False, clean=False):
    """Verilator build of a bench's build folder in this process (a child of run_child); clean
    builds from an empty folder."""
    build_dir, _, _ = bench_files(bench, build_root)
    cov = build_dir / f"coverage_{bench['name']}.dat"
    if cov.exists():
        cov.unlink()
    build_dir.mkdir(parents=True, exist_ok=True)
    # A quick build (the mutant run's) names its sources relative to its build folder, and
    # passes them among the arguments (cocotb makes a source file's path absolute): the
    # generated C++ names the source file in each assertion's message, and so is the same in
    # every copy of the repository, and the mutants' builds share ccache's objects of each
    # generated file that a mutation leaves unchanged. The line coverage data of the default
    # build needs absolute paths (make coverage).
    rel_to = build_dir if quick else None
    args, files = source_args(bench["sources"], rel_to)
    if quick:
        args, files = args + [str(f) for f in files], []
    sim_args = SIM_ARGS
    if quick:
        sim_args = [a for a in SIM_ARGS if a != "--coverage-line"]
    key = bench.get("build", bench["name"])
    short = sum(expected_run_s(b) for b in load_benches()
                if b.get("build", b["name"]) == key) <= SHORT_RUN_S
    runner, public_args = make_runner(bench, quick, rel_to, short)
    runner.build(
        sources=files,
        hdl_toplevel=bench["toplevel"],
        build_args=sim_args + bench.get("build_args", []) + public_args + args,
        parameters=bench.get("parameters", {}),
        build_dir=build_dir,
        clean=clean,
        log_file=build_dir / "build.log",
    )


def test(bench, build_root, test_filter=None, quick=False):
    """Run one bench on its built folder in this process (a child of run_child)."""
    build_dir, xml, log = bench_files(bench, build_root)
    cov = build_dir / f"coverage_{bench['name']}.dat"
    if cov.exists():
        cov.unlink()
    cov_plusargs = [] if quick else [f"+verilator+coverage+file+{cov}"]
    runner, _ = make_runner(bench, quick)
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
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(bench["dir"])]),
                   "NUMBA_OPT": os.environ.get("NUMBA_OPT", NUMBA_OPT)},
        results_xml=str(xml),
        log_file=log,
    )


def run_child(bench, build_root, step, limit, test_filter=None, quick=False, clean=False):
    """One step of a bench ("build" or "test") in a child process under a wall-clock limit;
    return None when it ran, else the bench's failure [(name, False, message)]. A build error,
    crash or time-out fails the bench."""
    name = bench["name"]
    cmd = [sys.executable, __file__, "--build", str(build_root), "--child", name, "--step", step]
    if test_filter:
        cmd += ["--test", test_filter]
    if quick:
        cmd.append("--quick")
    if clean:
        cmd.append("--clean")
    _, xml, _ = bench_files(bench, build_root)
    # The child runs in a session of its own, so that a time-out ends the build or the
    # simulator it started too, not only the child.
    proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                            start_new_session=True)
    try:
        out, err = proc.communicate(timeout=max(limit, 0.001))
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return [(name, False, "wall-clock time-out")]
    if proc.returncode != 0 and (step == "build" or not xml.exists()):
        tail = (out + err).strip().splitlines()[-3:]
        return [(name, False, "bench did not run: " + " | ".join(tail))]
    return None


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


# Expected wall time in seconds of each build folder's build ("build:<folder>", from the folder's
# creation to its executable) and of each bench's run on it (its test cases' times and 5 s of
# start), two at a time on two cores: the two-core run of .ci/run of the present suite
# (integration guide, "Continuous integration"), before NUMBA_OPT and OPT_SHORT. The order of
# the run depends on them, and which builds are short (SHORT_RUN_S). The wide benches' figures
# include an estimate for the cases added to them since (top_wide_dbg is new).
EXPECTED_S = {
    "build:top_boot": 245, "build:top_enterprise": 713, "build:top_static": 9,
    "build:top_wide": 1072, "build:unit_cells_common": 9, "build:unit_cells_ram": 11,
    "build:unit_csee_boot": 62, "build:unit_csee_enterprise": 248, "build:unit_csee_wide": 432,
    "build:unit_era_boot": 38, "build:unit_era_enterprise": 64, "build:unit_era_wide": 67,
    "build:unit_kes_boot": 42, "build:unit_kes_enterprise": 66, "build:unit_kes_wide": 144,
    "build:unit_rbd_boot": 51, "build:unit_rbd_enterprise": 115, "build:unit_rbd_wide": 149,
    "build:unit_syn_boot": 37, "build:unit_syn_enterprise": 90, "build:unit_syn_wide": 189,
    "top_boot_dbg": 115, "top_boot_decode": 124, "top_boot_errors": 175, "top_boot_rebuild": 133,
    "top_boot_regs": 58, "top_boot_traffic": 145, "top_enterprise_dbg": 129,
    "top_enterprise_decode": 86, "top_enterprise_errors": 210, "top_enterprise_perf": 124,
    "top_enterprise_rebuild": 112, "top_enterprise_regs": 159, "top_enterprise_traffic": 145,
    "top_static": 65, "top_wide_dbg": 100, "top_wide_errors": 100, "top_wide_main": 180,
    "top_wide_perf": 90,
    "unit_cells_common": 68, "unit_cells_ram": 8, "unit_csee_boot": 41, "unit_csee_enterprise": 57,
    "unit_csee_wide": 77, "unit_era_boot": 12, "unit_era_enterprise": 14, "unit_era_wide": 10,
    "unit_kes_boot": 14, "unit_kes_enterprise": 54, "unit_kes_wide": 61, "unit_rbd_boot": 34,
    "unit_rbd_enterprise": 114, "unit_rbd_wide": 132, "unit_syn_boot": 10, "unit_syn_enterprise": 9,
    "unit_syn_wide": 9,
}


def expected_build_s(bench):
    key = "build:" + bench.get("build", bench["name"])
    if key in EXPECTED_S:
        return EXPECTED_S[key]
    return 900 if bench["toplevel"] == "ers_top" else 60


def expected_run_s(bench):
    return EXPECTED_S.get(bench["name"], bench.get("timeout_s", 600) / 4)


class Scheduler:
    """Up to `jobs` tasks at once, the ready task of the highest priority first; a task may add
    further tasks."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.ready = []
        self.outstanding = 0
        self.count = 0
        self.errors = []
        self.cond = threading.Condition()

    def add(self, priority, task):
        with self.cond:
            self.count += 1
            self.outstanding += 1
            heapq.heappush(self.ready, (-priority, self.count, task))
            self.cond.notify()

    def _worker(self):
        while True:
            with self.cond:
                while not self.ready and self.outstanding:
                    self.cond.wait()
                if not self.ready:
                    return
                task = heapq.heappop(self.ready)[2]
            try:
                task()
            except BaseException as exc:  # reported after the run; the others go on
                self.errors.append(exc)
            finally:
                with self.cond:
                    self.outstanding -= 1
                    self.cond.notify_all()

    def run(self):
        workers = [threading.Thread(target=self._worker) for _ in range(max(1, self.jobs))]
        for w in workers:
            w.start()
        for w in workers:
            w.join()
        if self.errors:
            raise self.errors[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", action="append", help="run benches whose name contains this")
    parser.add_argument("-j", type=int, default=min(8, cores()))
    parser.add_argument("--test", help="run only the test cases matching this expression")
    parser.add_argument("--quick", action="store_true",
                        help="build without line coverage, C++ at -O0 (mutant runs)")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    parser.add_argument("--step", choices=["build", "test"], help=argparse.SUPPRESS)
    parser.add_argument("--clean", action="store_true", help=argparse.SUPPRESS)
    opts = parser.parse_args()
    build_root = Path(opts.build).resolve()
    if opts.child:
        bench = next(b for b in load_benches() if b["name"] == opts.child)
        if opts.step in (None, "build"):
            compile_env(build_root)
            build(bench, build_root, opts.quick, opts.clean)
        if opts.step in (None, "test"):
            test(bench, build_root, opts.test, opts.quick)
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
    sched = Scheduler(opts.j)

    def report(bench_results):
        with lock:
            for name, ok, msg in bench_results:
                results.append((name, ok, msg))
                state = "PASS" if ok else ("FAIL (known)" if name in known else "FAIL")
                print(f"{state:13} {name} {msg}".rstrip(), flush=True)

    def build_priority(group):
        return expected_build_s(group[0]) + max(expected_run_s(b) for b in group)

    def run_task(bench, limit):
        _, xml, _ = bench_files(bench, build_root)
        if xml.exists():
            xml.unlink()
        failure = run_child(bench, build_root, "test", limit, opts.test, opts.quick)
        report(failure or parse_results(bench["name"], xml))

    def build_task(group, clean=False):
        """Build the group's folder under its first bench's wall-clock limit, then queue its
        benches; a failed build fails that bench and the next one builds again, from an empty
        folder after a time-out (a killed compile or link can leave a file that make takes for
        up to date)."""
        owner = group[0]
        _, xml, _ = bench_files(owner, build_root)
        if xml.exists():
            xml.unlink()
        start = time.monotonic()
        limit = owner.get("timeout_s", 600)
        failure = run_child(owner, build_root, "build", limit, opts.test, opts.quick, clean)
        if failure:
            report(failure)
            timed_out = failure[0][2] == "wall-clock time-out"
            if len(group) > 1:
                sched.add(build_priority(group[1:]), lambda: build_task(group[1:], timed_out))
            return
        left = limit - (time.monotonic() - start)
        for i, b in enumerate(group):
            run_limit = left if i == 0 else b.get("timeout_s", 600)
            sched.add(expected_run_s(b), lambda b=b, t=run_limit: run_task(b, t))

    for group in groups.values():
        sched.add(build_priority(group), lambda g=group: build_task(g))
    sched.run()
    passed = sum(1 for _, ok, _ in results if ok)
    failed = [n for n, ok, _ in results if not ok]
    unexpected = [n for n in failed if n not in known]
    if failed:
        print(f"known failures: {len(failed) - len(unexpected)}, new failures: {len(unexpected)}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
