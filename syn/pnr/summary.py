#!/usr/bin/env python3
"""Summary of make pnr: reads each unit's final layout reports and checks them.

Usage: summary.py WORK CONFIG UNIT...

For each unit, WORK/UNIT holds the flow's work area (reports/asap7/UNIT_CONFIG/base) and the
stamp file run.stamp, which make pnr writes into the emptied folder before the unit's run. Read
there: 6_ers_pnr.rpt (written by syn/pnr/final_report.tcl: routed and unrouted nets, worst
setup and hold slack per corner, OpenSTA's constraint check) and 5_route_drc.rpt (the
detailed router's violations). A unit passes with every net routed, no DRC violation, no
negative slack at WC or BC and no warning of the constraint check (unclocked register or latch
pins, ports without a delay, unconstrained endpoints, loops). A unit without the stamp was not
run, and one whose reports or sections are missing, or older than its stamp, did not finish
its layout in that run: both fail. The pieces must cover the design: the top's own logic
(ers_top) and every unit cut out of it (listed by syn/pnr/unit.tcl in WORK/ers_top/units.txt)
must be among the units given, else the run fails. The pieces must come from one netlist: each
piece's WORK/UNIT/netlist.sha256 (the whole top's netlist when the piece was cut) and the
budget file's "# netlist sha256" line (WORK/budget.txt) must name one hash; a piece without its
hash file fails, and so does the run when the hashes differ or the budget's line is missing.
Exit status 1 unless all pass.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STAMP = "run.stamp"
HASH = "netlist.sha256"
TOP = "ers_top"


def read_unit(base, stamp):
    """Figures of one unit as a dict; 'error' names what is missing or stale."""
    figs = {}
    rpt = base / "6_ers_pnr.rpt"
    drc = base / "5_route_drc.rpt"
    for path, what in ((rpt, "final report"), (drc, "detailed route report")):
        if not path.is_file():
            return {"error": f"no {what} {path.name} (layout not finished)"}
        if path.stat().st_mtime < stamp.stat().st_mtime:
            return {"error": f"{path.name} older than the run's start (layout not finished)"}
    text = rpt.read_text()
    for key in ("routed", "unrouted"):
        m = re.search(rf"^nets {key} (\d+)$", text, re.M)
        if not m:
            return {"error": f"no 'nets {key}' line in {rpt.name}"}
        figs[key] = int(m.group(1))
    for corner in CORNERS:
        for check in CHECKS:
            m = re.search(rf"^slack {corner} {check} (\S+)", text, re.M)
            if not m or m.group(1) == "none":
                return {"error": f"no {check} slack at {corner} in {rpt.name}"}
            figs[f"{corner} {check}"] = float(m.group(1))
    m = re.search(r"^check_setup begin$(.*?)^check_setup end$", text, re.M | re.S)
    if not m:
        return {"error": f"no constraint check section in {rpt.name}"}
    # Every warning or error of the section fails the unit, OpenSTA's "Warning: There is 1
    # unclocked register/latch pin.", "Warning: There are 3 unconstrained endpoints." and the
    # ports "missing set_input_delay" or "missing set_output_delay" among them.
    figs["constraint warnings"] = [
        line.strip()
        for line in m.group(1).splitlines()
        if line.strip().startswith(("Warning", "Error"))
    ]
    figs["drc"] = len(re.findall(r"^\s*violation type", drc.read_text(), re.M))
    return figs


def missing_pieces(work, units):
    """What the pieces given leave out of the design, as a list of messages."""
    if TOP not in units:
        return [f"{TOP} (the top's own logic) is not among the pieces"]
    record = work / TOP / "units.txt"
    if not record.is_file():
        return [f"no list {record} of the units cut out of the top"]
    cut = record.read_text().split()
    if not cut:
        return [f"no unit in {record}"]
    return [f"{u} (cut out of the top) is not among the pieces"
            for u in sorted(cut) if u not in units]


def read_hash(path, prefix):
    """The sha256 of the line of path that starts with prefix (sha256sum's form), or None."""
    if not path.is_file():
        return None
    m = re.search(rf"^{re.escape(prefix)}([0-9a-f]{{64}})(?=\s|$)", path.read_text(), re.M)
    return m.group(1) if m else None


def netlist_hashes(work, hashes):
    """Messages of failure unless every piece and the budget name one netlist hash."""
    budget = work / "budget.txt"
    digest = read_hash(budget, "# netlist sha256 ")
    if not digest:
        return [f"no '# netlist sha256' line in {budget}"]
    pieces = {}
    for unit, h in list(hashes.items()) + [(budget.name, digest)]:
        pieces.setdefault(h, []).append(unit)
    if len(pieces) == 1:
        print(f"pnr: netlist sha256 {digest} ({budget.name} and {len(hashes)} pieces)")
        return []
    return ["the pieces come from different netlists: "
            + "; ".join(f"sha256 {d}: {' '.join(u)}" for d, u in pieces.items())]


def failures(figs):
    """Figures not met."""
    out = []
    if figs["unrouted"] > 0:
        out.append(f"{figs['unrouted']} nets unrouted")
    if figs["drc"] > 0:
        out.append(f"{figs['drc']} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            if figs[f"{corner} {check}"] < 0:
                out.append(f"negative {check} slack at {corner}")
    out.extend(figs["constraint warnings"])
    return out


def main():
    if len(sys.argv) < 4:
        print(__doc__)
        return 2
    work, config, units = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    header = "unit            nets routed  unrouted  DRC  WC setup  WC hold  BC setup  BC hold"
    print(header)
    passed = 0
    hashes = {}
    for unit in units:
        base = work / unit / "reports" / "asap7" / f"{unit}_{config}" / "base"
        stamp = work / unit / STAMP
        if not stamp.is_file():
            print(f"{unit:<16}FAIL: not run (no {STAMP})")
            continue
        digest = read_hash(work / unit / HASH, "")
        if not digest:
            print(f"{unit:<16}FAIL: no netlist hash (no {HASH} or no hash in it)")
            continue
        hashes[unit] = digest
        figs = read_unit(base, stamp)
        if "error" in figs:
            print(f"{unit:<16}FAIL: {figs['error']}")
            continue
        row = (
            f"{unit:<16}{figs['routed']:>11}  {figs['unrouted']:>8}  {figs['drc']:>3}"
            + "".join(f"  {figs[f'{c} {k}']:>7.1f}" for c in CORNERS for k in CHECKS)
        )
        bad = failures(figs)
        print(row + ("  FAIL: " + "; ".join(bad) if bad else "  pass"))
        passed += not bad
    missing = missing_pieces(work, units) + netlist_hashes(work, hashes)
    for msg in missing:
        print(f"pnr: FAIL: {msg}")
    print(f"pnr: {passed} of {len(units)} units pass (slack in ps)")
    return 0 if passed == len(units) and not missing else 1


if __name__ == "__main__":
    sys.exit(main())
