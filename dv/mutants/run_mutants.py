"""Mutant run: every planted bug of dv/mutants/mutants.tsv (deliberate test bugs, never part of
the product) is applied to its own copy of the repository and run against the test that is to
catch it, with dv/run.py in that copy. Only the named test case runs (dv/run.py --test), in a
quick build of the bench (dv/run.py --quick: no line coverage, C++ compiled at -O0; the RTL is
the product's with the one line changed, assertions on). Where ccache is installed, the C++
compiles go through it (cache in the build folder), so that the Verilator runtime and the
unchanged parts of the model are compiled once for all mutants. Mutants start longest first:
the proofs, then the builds of the largest configuration's top level, the other top-level
builds, the unit benches last.

A mutant is killed when its test runs and fails: a failed check, a scoreboard mismatch, an
assertion or the testbench's cycle watchdog. A build error, a bench that did not run or a
wall-clock time-out is not a kill. A row whose bench is "eqy" is a mutant proved equivalent:
its test column names the eqy configuration in dv/mutants, which is run again on the product
("gold") and the mutated copy ("gate"); the row counts only when eqy passes. A row whose note
starts with "waived:" (at most two, each with its reason in the note) is not run. The run fails
unless every other mutant is killed or proved equivalent, when a mutant's build breaks, or when
a row cannot be applied (its old text is not found exactly once in the file, or its test is a
known failure of the correct design).

Usage: run_mutants.py [--build DIR] [-j N] [--only ID ...]
"""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "bench", "test", "old", "new", "note"]
MAX_WAIVED = 2
KNOWN = ROOT / "dv" / "known_failures.txt"


def known_failures():
    if not KNOWN.exists():
        return set()
    return {ln.split("#")[0].strip() for ln in KNOWN.read_text().splitlines()} - {""}


def load_table():
    rows = []
    with TABLE.open() as f:
        lines = [ln for ln in f if ln.strip() and not ln.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        if list(row.keys()) != COLUMNS:
            raise ValueError(f"table columns {list(row.keys())}, expected {COLUMNS}")
        rows.append(row)
    return rows


def make_copy(row, work):
    """Copy the repository's tracked files into work/src and apply the mutant there."""
    src = work / "src"
    if src.exists():
        shutil.rmtree(src)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        dst = src / name
        dst.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, dst)
    target = src / row["file"]
    text = target.read_text()
    if text.count(row["old"]) != 1:
        raise ValueError(f"old text found {text.count(row['old'])} times in {row['file']}")
    target.write_text(text.replace(row["old"], row["new"]))
    return src


def build_env(build_root):
    """Environment of a mutant's dv/run.py: compiles through ccache where it is installed."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = str(build_root / "ccache")
        env["CCACHE_BASEDIR"] = str(build_root)
        env["CCACHE_NOHASHDIR"] = "1"
    return env


def prove_one(row, work, src):
    """Equivalence proof of a mutant: eqy with the product as gold and the copy as gate."""
    for name, target in (("gold", ROOT), ("gate", src)):
        link = work / name
        if link.is_symlink() or link.exists():
            link.unlink()
        link.symlink_to(target)
    start = time.monotonic()
    cmd = ["eqy", "-f", "-d", "eqy", "-j", "1", str(ROOT / "dv" / "mutants" / row["test"])]
    try:
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True)
    except OSError as exc:
        return row, "NOT PROVED", f"eqy did not run: {exc}", 0.0
    seconds = time.monotonic() - start
    (work / "eqy.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode == 0 and "DONE (PASS" in proc.stdout:
        return row, "EQUIVALENT", "eqy proved every partition", seconds
    return row, "NOT PROVED", f"eqy returned {proc.returncode}", seconds


def run_one(row, build_root, known):
    work = build_root / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    if row["bench"] == "eqy":
        try:
            src = make_copy(row, work)
        except (ValueError, OSError) as exc:
            return row, "NOT APPLIED", str(exc), 0.0
        return prove_one(row, work, src)
    if any(name == f"{row['bench']}.{row['test']}" or name.startswith(f"{row['bench']}."
                                                                          f"{row['test']}_")
           for name in known):
        return row, "NOT APPLIED", "its test is a known failure of the correct design", 0.0
    try:
        src = make_copy(row, work)
    except (ValueError, OSError) as exc:
        return row, "NOT APPLIED", str(exc), 0.0
    start = time.monotonic()
    cmd = [sys.executable, str(src / "dv" / "run.py"), "--build", str(work / "build"),
           "--only", row["bench"], "--test", row["test"], "-j", "1", "--quick"]
    proc = subprocess.run(cmd, cwd=src, capture_output=True, text=True, env=build_env(build_root))
    seconds = time.monotonic() - start
    (work / "run.log").write_text(proc.stdout + proc.stderr)
    lines = [ln for ln in proc.stdout.splitlines() if ln.startswith(("PASS", "FAIL"))]
    builds = list((work / "build" / "sim").glob("*/build.log"))
    built = any((b.parent / "Vtop.mk").exists() and any(
        f.is_file() and os.access(f, os.X_OK) and f.suffix == "" and not f.name.startswith("V")
        for f in b.parent.iterdir()) for b in builds)
    if not built:
        return row, "BUILD FAILED", "not a kill: the mutant's build broke", seconds
    if not lines:
        return row, "SURVIVED", "no test ran", seconds
    if any("time-out" in ln or "did not run" in ln or "no test cases ran" in ln
           or "no results file" in ln for ln in lines):
        return row, "SURVIVED", "not a kill: " + lines[0], seconds
    if any(ln.startswith("FAIL") for ln in lines):
        return row, "KILLED", lines[0].split()[1], seconds
    return row, "SURVIVED", "test passed", seconds


def start_rank(row):
    """Order of the mutants' start: proofs, then top-level builds of the large configurations
    (several times a boot build's compile), the boot top level, then the unit benches."""
    bench = row["bench"]
    if bench == "eqy":
        return 0
    if bench.startswith(("top_enterprise", "top_wide")):
        return 1
    return 2 if bench.startswith("top_") else 3


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--only", nargs="*")
    opts = parser.parse_args()
    rows = load_table()
    waived = [r for r in rows if r["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED}")
        return 1
    todo = [r for r in rows if r not in waived and (not opts.only or r["id"] in opts.only)]
    build_root = Path(opts.build).resolve()
    known = known_failures()
    results = []
    start = time.monotonic()
    # Longest first, so that the small unit builds fill the end of the run.
    todo.sort(key=start_rank)
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.j) as pool:
        for fut in concurrent.futures.as_completed([pool.submit(run_one, r, build_root, known)
                                                    for r in todo]):
            row, state, detail, seconds = fut.result()
            results.append((row, state))
            print(f"{state:12} {row['id']} {row['file']}:{row['line']} {row['bench']}."
                  f"{row['test']} {seconds:.0f} s: {detail}", flush=True)
    for row in waived:
        print(f"{'WAIVED':12} {row['id']} {row['file']}:{row['line']} {row['note']}")
    killed = sum(1 for _, s in results if s == "KILLED")
    proved = sum(1 for _, s in results if s == "EQUIVALENT")
    print(f"mutants: {killed} killed, {proved} proved equivalent, "
          f"{len(results) - killed - proved} neither, {len(waived)} waived, of {len(rows)}, "
          f"in {time.monotonic() - start:.0f} s")
    # The plain summary line that ends every check of the test command.
    print(f"{killed + proved} passed, {len(results) - killed - proved} failed")
    return 0 if killed + proved == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
