"""Summary of the timing and area reports of one synthesized configuration (make sta).

Reads timing.rpt, paths.json and area.rpt written by syn/sta.tcl in the folder given as the
argument; prints the worst slack per path group, the 20 worst paths grouped by unit (start and
end points, slack in ps), OpenSTA's constraint check, and the cell count and area per unit with
the RAM macros used. Writes the same text to summary.txt there. Fails when a report or a section
of one is missing, when a clock of the design lacks its setup, hold or fast-corner hold group or
a setup group has no path or a negative slack, and on any line of the constraint check
(unclocked register or latch pins, ports without a delay, unconstrained endpoints, loops). Hold
before placement is reported, not checked: the layout's hold repair fixes it.
"""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

TIMING_SECTIONS = [
    "reset_paths", "worst_slack_per_group", "worst_paths_full", "check_setup", "end"
]
AREA_SECTIONS = ["cells", "end"]


def sections(path, names):
    """Text of each "=== section: NAME" block of a report; exits when one is missing."""
    if not path.exists():
        sys.exit(f"summary: report {path} is missing")
    out, cur = {}, None
    for line in path.read_text().splitlines():
        m = re.match(r"=== section: (\w+)", line)
        if m:
            cur = m.group(1)
            out[cur] = []
        elif cur:
            out[cur].append(line)
    missing = [n for n in names if n not in out]
    if missing:
        sys.exit(f"summary: {path.name} lacks section(s) {', '.join(missing)}")
    return out


def unit_of(name):
    """The top-level instance a hierarchical name lies in, as the unit's name."""
    first = re.split(r"[/.]", name.lstrip("\\"), maxsplit=1)[0]
    if first == name.lstrip("\\") and "/" not in name:
        return "top"
    return re.sub(r"^u_", "", first)


def main():
    folder = Path(sys.argv[1])
    timing = sections(folder / "timing.rpt", TIMING_SECTIONS)
    area = sections(folder / "area.rpt", AREA_SECTIONS)
    pj = folder / "paths.json"
    if not pj.exists():
        sys.exit(f"summary: report {pj} is missing")
    paths = json.loads(pj.read_text()).get("checks", [])
    if not paths:
        sys.exit("summary: paths.json holds no path")
    lines = ["worst slack per path group (ps): setup and hold at the slow corner,"
             " hold_fast at the fast corner"]
    worst_by_group, slack_by_group, cur, clocks = {}, {}, None, None
    for ln in timing["worst_slack_per_group"]:
        m = re.match(r"clocks (.+)$", ln)
        if m:
            clocks = m.group(1).split()
            continue
        m = re.match(r"group (\w+) (setup|hold_fast|hold)$", ln)
        if m:
            cur = f"{m.group(1)} {m.group(2)}"
            worst_by_group[cur] = "no path"
            continue
        m = re.match(r"(\S+) .* (-?\d+(?:\.\d+)?) \((MET|VIOLATED)\)\s*$", ln)
        if cur and m and worst_by_group[cur] == "no path":
            worst_by_group[cur] = f"{m.group(2)} at {m.group(1)}"
            slack_by_group[cur] = float(m.group(2))
    if not clocks:
        sys.exit("summary: timing.rpt names no clock")
    wanted = {f"{c} {k}" for c in clocks for k in ("setup", "hold", "hold_fast")}
    if not wanted <= set(worst_by_group):
        sys.exit("summary: path group(s) missing in timing.rpt: "
                 + ", ".join(sorted(wanted - set(worst_by_group))))
    setup_fail = [f"{c} setup: " + worst_by_group[f"{c} setup"] for c in clocks
                  if slack_by_group.get(f"{c} setup", -1.0) < 0]
    for g, v in worst_by_group.items():
        lines.append(f"  {g:16} {v}")
    # OpenSTA words its findings "Warning: There is 1 unclocked register/latch pin.", "Warning:
    # There are 3 unconstrained endpoints." and so on, each followed by the names (-verbose);
    # every line of the section fails the run.
    warnings = [ln.strip() for ln in timing["check_setup"] if ln.strip()]
    lines.append("constraint check: " + ("; ".join(warnings) if warnings else "no warning"))
    lines.append("paths from the reset synchronizers (unbuffered before placement), worst:")
    lines += [
        "  " + ln for ln in timing["reset_paths"] if re.match(r"reset |\S+ .*\d", ln)
    ][:8]
    worst = sorted(paths, key=lambda p: float(p["slack"]))[:20]
    by_unit = defaultdict(list)
    for p in worst:
        by_unit[unit_of(p["endpoint"].rsplit("/", 1)[0])].append(p)
    lines.append("20 worst paths by unit of the endpoint (slack ps, startpoint -> endpoint):")
    for unit, ps in sorted(by_unit.items(), key=lambda kv: float(kv[1][0]["slack"])):
        lines.append(f"  {unit}:")
        for p in ps:
            slack = float(p["slack"]) * (1e12 if abs(float(p["slack"])) < 1e-3 else 1)
            lines.append(f"    {slack:8.1f}  {p['startpoint']} -> {p['endpoint']}")
    cells = defaultdict(int)
    areas = defaultdict(float)
    macros = defaultdict(int)
    for ln in area["cells"]:
        f = ln.split()
        if len(f) != 3:
            continue
        unit = unit_of(f[0])
        cells[unit] += 1
        areas[unit] += float(f[2])
        if f[1].startswith("fake"):
            macros[f"{unit}: {f[1]}"] += 1
    if not cells:
        sys.exit("summary: area.rpt lists no cell")
    lines.append("cells and area (um^2) by unit:")
    for unit in sorted(cells, key=lambda u: -areas[u]):
        lines.append(f"  {unit:12} {cells[unit]:8d} {areas[unit]:12.1f}")
    lines.append(f"  {'total':12} {sum(cells.values()):8d} {sum(areas.values()):12.1f}")
    lines.append("RAM macros:")
    lines += [f"  {k} x{v}" for k, v in sorted(macros.items())] or ["  none"]
    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text)
    print(text, end="")
    status = 0
    if warnings:
        print("summary: FAIL, the constraint check warns")
        status = 1
    if setup_fail:
        print("summary: FAIL, " + "; ".join(setup_fail) + " (no path or negative setup slack)")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
