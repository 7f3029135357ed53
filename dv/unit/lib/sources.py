"""Source lists of the unit benches: the committed file list (rtl/ers.f), the unit's own RTL
files not yet listed there (packages first), the generic protocol checkers, the unit's bound
checkers when they exist, and the bench's harness."""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# Enterprise and boot parameter sets of the unit benches.
ENTERPRISE = {"P": 16, "T_MAX": 16, "N_SOLVERS": 2, "N_PROFILES": 8}
BOOT = {"P": 4, "T_MAX": 4, "N_SOLVERS": 1, "N_PROFILES": 2}


# Generic checkers a harness or a unit's bind file may instantiate.
GENERIC_CHECKERS = ["ers_chk_vr.sv", "ers_chk_fifo.sv", "ers_chk_onehot.sv"]


def listed_files():
    """Files named in rtl/ers.f, resolved."""
    flist = ROOT / "rtl" / "ers.f"
    out = set()
    for line in flist.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("-"):
            out.add((flist.parent / line).resolve())
    return out


def checker_files(unit):
    sva = ROOT / "dv" / "sva"
    files = [sva / name for name in GENERIC_CHECKERS]
    files += sorted(sva.glob(f"ers_{unit}*_chk.sv"))
    files += sorted(sva.glob(f"ers_{unit}*_bind.sv"))
    return files


def unit_sources(unit, harness):
    """unit: RTL folder name under rtl/ (syn, era, kes, csee); harness: file in the bench dir."""
    listed = listed_files()
    rtl = sorted((ROOT / "rtl" / unit).glob("*.sv"),
                 key=lambda p: (not p.name.endswith("_pkg.sv"), p.name))
    own = [p for p in rtl if p.resolve() not in listed]
    files = ["rtl/ers.f"]
    files += [str(p.relative_to(ROOT)) for p in own]
    files += [str(p.relative_to(ROOT)) for p in checker_files(unit)]
    files += [str(Path(h).relative_to(ROOT)) for h in harness]
    return files
