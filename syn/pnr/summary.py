#!/usr/bin/env python3
"""Summary of make pnr: reads each unit's final layout reports and checks them.

Usage: summary.py WORK CONFIG UNIT...

For each unit, WORK/UNIT holds the flow's work area (reports/asap7/UNIT_CONFIG/base) and the
stamp file run.stamp, which make pnr writes into the emptied folder before the unit's run, and
flow.rc, the flow's exit status. Read there: 6_ers_pnr.rpt (written by
syn/pnr/final_report.tcl: routed and unrouted nets, worst setup and hold slack per corner, the
violations of the library's slew, capacitance and fanout limits, the clock tree's latency and
OpenSTA's constraint check), 5_route_drc.rpt (the detailed router's violations) and the
router's own count of them in its metrics (logs/.../5_2_route.json). A unit passes with its
flow ended with status 0, every net routed, no DRC violation by either count, no negative slack
at WC or BC, no limit violation and an empty constraint check (OpenSTA's unclocked register or
latch pins, ports without a delay, unconstrained endpoints, loops); its clock latency (the
latest arrival at its flops, per clock) is printed. A unit without the stamp was not run, and
one whose reports or sections are missing, or older than its stamp, did not finish its layout
in that run: both fail. The pieces must cover the design: the top's own logic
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
FLOW_RC = "flow.rc"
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
    m = re.search(r"^limits slew (\d+) capacitance (\d+) fanout (\d+)$", text, re.M)
    if not m:
        return {"error": f"no 'limits' line in {rpt.name}"}
    figs["limits"] = dict(zip(("slew", "capacitance", "fanout"), map(int, m.groups())))
    m = re.search(r"^clock_latency begin$(.*?)^clock_latency end$", text, re.M | re.S)
    if not m:
        return {"error": f"no clock latency section in {rpt.name}"}
    latency = {}
    clock = None
    for line in m.group(1).splitlines():
        c = re.match(r"^Clock (\S+)$", line.strip())
        if c:
            clock = c.group(1)
        lat = re.match(r"^\s*(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?) latency$", line)
        if clock and lat:
            latency[clock] = max(latency.get(clock, 0.0), float(lat.group(2)))
    if not latency:
        return {"error": f"no clock latency figure in {rpt.name}"}
    figs["latency"] = latency
    m = re.search(r"^check_setup begin$(.*?)^check_setup end$", text, re.M | re.S)
    if not m:
        return {"error": f"no constraint check section in {rpt.name}"}
    # Every line of the section fails the unit: OpenSTA's "Warning: There is 1 unclocked
    # register/latch pin.", "Warning: There are 3 unconstrained endpoints." and the ports
    # "missing set_input_delay" or "missing set_output_delay" among them, each with the names of
    # what it found on the lines below (-verbose).
    figs["constraint warnings"] = [
        line.strip() for line in m.group(1).splitlines() if line.strip()
    ]
    figs["drc"] = len(re.findall(r"^\s*violation type", drc.read_text(), re.M))
    # The router's own count (the flow's metrics of the detailed route) must agree.
    metrics = base.parents[3] / "logs" / base.relative_to(base.parents[3] / "reports") \
        / "5_2_route.json"
    if not metrics.is_file():
        return {"error": f"no detailed route metrics {metrics.name}"}
    m = re.search(r'"detailedroute__route__drc_errors": (\d+)', metrics.read_text())
    if not m:
        return {"error": f"no DRC count in {metrics.name}"}
    figs["drc metric"] = int(m.group(1))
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
    if figs["drc"] > 0 or figs["drc metric"] > 0:
        out.append(f"{max(figs['drc'], figs['drc metric'])} DRC violations")
    for kind, count in figs["limits"].items():
        if count > 0:
            out.append(f"{count} {kind} limit violations")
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
    header = ("unit            nets routed  unrouted  DRC  WC setup  WC hold  BC setup  BC hold"
              "  clock latency")
    print(header)
    passed = 0
    hashes = {}
    for unit in units:
        base = work / unit / "reports" / "asap7" / f"{unit}_{config}" / "base"
        stamp = work / unit / STAMP
        if not stamp.is_file():
            print(f"{unit:<16}FAIL: not run (no {STAMP})")
            continue
        rc = work / unit / FLOW_RC
        if not rc.is_file() or rc.read_text().strip() != "0":
            what = rc.read_text().strip() if rc.is_file() else f"no {FLOW_RC}"
            print(f"{unit:<16}FAIL: the flow did not end with status 0 ({what})")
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
            + "  " + " ".join(f"{c} {v:.1f}" for c, v in sorted(figs["latency"].items()))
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
