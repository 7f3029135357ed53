"""Coverage sign-off of the last `make test` run: RTL line and branch coverage and the test plan's
cover points.

Reads the summary that lcov wrote of the RTL's merged Verilator coverage (line coverage: the
statements and the branches of every if and case of rtl/), and the test plan's cover points
(doc/testplan.rst, section "Cover points": each bullet names the tests that cover it, by test
module, or says "not yet") against the results files of the same run. Prints one line per
figure and per unmet cover point; fails when a figure is below the requirements' 90 %, when a
cover point is not yet covered or names a test that did not pass, or when an input is missing
or cannot be parsed. As for failing tests, a shortfall listed in dv/known_failures.txt (a
figure as "coverage:lines" or "coverage:branches"; a cover point through the failing test case
that makes it unmet) is reported as known and does not fail the check; each such entry has its
line in the known-issues list.

Usage: coverage_check.py LCOV_SUMMARY_TEXT RESULTS_ROOT
"""

import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LIMIT = 90.0


def figures(summary_text):
    """Line and branch percentages from `lcov --summary` output."""
    found = {}
    for kind in ("lines", "branches"):
        m = re.search(rf"^\s*{kind}\.*:\s*([0-9.]+)%\s*\((\d+) of (\d+)", summary_text, re.M)
        if not m:
            raise ValueError(f"no {kind} figure in the lcov summary")
        found[kind] = (float(m.group(1)), int(m.group(2)), int(m.group(3)))
    return found


def known_entries():
    known = set()
    for line in (ROOT / "dv" / "known_failures.txt").read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            known.add(line)
    return known


def passed_modules(results_root, known):
    """Test modules with at least one case run and none failed, from every results file, and
    the modules whose only failing cases are listed as known failures."""
    state = {}
    known_cases = {k.split(".", 1)[1] for k in known if "." in k}
    known_bad = {}
    files = list(Path(results_root).glob("*/results*.xml"))
    if not files:
        raise ValueError(f"no results files under {results_root}")
    for xml in files:
        for case in ET.parse(xml).getroot().iter("testcase"):
            module = case.get("classname", "").split(".")[-1]
            bad = any(case.find(t) is not None for t in ("failure", "error", "skipped"))
            state[module] = state.get(module, True) and not bad
            if bad:
                listed = case.get("name") in known_cases
                known_bad[module] = known_bad.get(module, True) and listed
    passed = {m for m, ok in state.items() if ok}
    return passed, {m for m, ok in known_bad.items() if ok}


def cover_points():
    """(text, [test modules], not_yet) for every bullet of the test plan's cover points."""
    text = (ROOT / "doc" / "testplan.rst").read_text()
    m = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n)", text, re.M | re.S)
    if not m:
        raise ValueError("no 'Cover points' section in doc/testplan.rst")
    points = []
    for bullet in re.split(r"^\* ", m.group(1), flags=re.M)[1:]:
        item = " ".join(bullet.split())
        if not item:
            continue
        points.append((item, re.findall(r"\b(test_\w+)", item), "not yet" in item))
    if not points:
        raise ValueError("no cover points found")
    return points


def main():
    summary, results_root = Path(sys.argv[1]), Path(sys.argv[2])
    known = known_entries()
    unmet = known_unmet = 0
    for kind, (pct, hit, total) in figures(summary.read_text()).items():
        listed = f"coverage:{kind}" in known
        state = "met" if pct >= LIMIT else ("UNMET (known)" if listed else "UNMET")
        print(f"coverage: RTL {kind} {pct:.1f}% ({hit} of {total}), limit {LIMIT:.0f}%: {state}")
        if pct < LIMIT:
            known_unmet += listed
            unmet += not listed
    passed, known_bad = passed_modules(results_root, known)
    points = cover_points()
    for item, tests, not_yet in points:
        missing = [t for t in tests if t not in passed]
        if not_yet or missing or not tests:
            why = "not yet covered" if not_yet or not tests else f"{', '.join(missing)} not passed"
            listed = bool(missing) and not not_yet and all(t in known_bad for t in missing)
            print(f"coverage: cover point UNMET{' (known)' if listed else ''} ({why}): {item[:80]}")
            known_unmet += listed
            unmet += not listed
    checks = len(points) + 2
    print(f"coverage: {len(points)} cover points, {unmet} unmet, {known_unmet} known shortfalls")
    print("coverage: FAILED" if unmet else "coverage: passed")
    # The same summary line as the test run, over the coverage checks (two figures and the
    # cover points); known shortfalls count as failed, as known test failures do.
    print(f"{checks - unmet - known_unmet} passed, {unmet + known_unmet} failed")
    return 1 if unmet else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ValueError, OSError, ET.ParseError, IndexError) as exc:
        print(f"coverage: cannot check: {exc}")
        sys.exit(1)
