"""Mutant run: every planted bug of dv/mutants/mutants.tsv (deliberate test bugs, never part of
the product) is applied to its own copy of the repository and run against the test that is to
catch it, with dv/run.py in that copy.

A mutant is killed when its test runs and fails: a failed check, a scoreboard mismatch, an
assertion or the testbench's cycle watchdog. A build error, a bench that did not run or a
wall-clock time-out is not a kill. A mutant marked "equivalent" in the table is not run: its
proof is named in its row (at most two such rows). The run fails unless every other mutant is
killed, or when a row cannot be applied (its old text is not found exactly once in the file).

Usage: run_mutants.py [--build DIR] [-j N] [--only ID ...]
"""

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "bench", "test", "old", "new", "note"]
MAX_EQUIVALENT = 2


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


def run_one(row, build_root):
    work = build_root / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    try:
        src = make_copy(row, work)
    except (ValueError, OSError) as exc:
        return row, "NOT APPLIED", str(exc)
    cmd = [sys.executable, str(src / "dv" / "run.py"), "--build", str(work / "build"),
           "--only", row["bench"], "--test", row["test"], "-j", "1"]
    proc = subprocess.run(cmd, cwd=src, capture_output=True, text=True)
    (work / "run.log").write_text(proc.stdout + proc.stderr)
    lines = [ln for ln in proc.stdout.splitlines() if ln.startswith(("PASS", "FAIL"))]
    if not lines:
        return row, "SURVIVED", "no test ran"
    if any("time-out" in ln or "did not run" in ln or "no test cases ran" in ln
           or "no results file" in ln for ln in lines):
        return row, "SURVIVED", "not a kill: " + lines[0]
    if any(ln.startswith("FAIL") for ln in lines):
        return row, "KILLED", lines[0].split()[1]
    return row, "SURVIVED", "test passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--only", nargs="*")
    opts = parser.parse_args()
    rows = load_table()
    equivalent = [r for r in rows if r["note"].startswith("equivalent")]
    if len(equivalent) > MAX_EQUIVALENT:
        print(f"mutants: {len(equivalent)} rows marked equivalent, at most {MAX_EQUIVALENT}")
        return 1
    todo = [r for r in rows if r not in equivalent and (not opts.only or r["id"] in opts.only)]
    build_root = Path(opts.build).resolve()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.j) as pool:
        for fut in concurrent.futures.as_completed([pool.submit(run_one, r, build_root)
                                                    for r in todo]):
            row, state, detail = fut.result()
            results.append((row, state))
            print(f"{state:12} {row['id']} {row['file']}:{row['line']} {detail}", flush=True)
    for row in equivalent:
        print(f"{'EQUIVALENT':12} {row['id']} {row['file']}:{row['line']} {row['note']}")
    killed = sum(1 for _, s in results if s == "KILLED")
    print(f"mutants: {killed} killed, {len(results) - killed} not killed, "
          f"{len(equivalent)} equivalent, of {len(rows)}")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
