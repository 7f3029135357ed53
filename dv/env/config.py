"""Configuration of the engine under test: which shipped parameter set the simulation was built
with (found from the port widths of ers_top, then read from the configuration's file list), and
which units the file list holds (a test that needs a unit not yet in the build fails at once and
says so)."""

import os
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CFG_DIR = ROOT / "rtl" / "cfg"
CONFIGS = ("enterprise", "boot", "wide")


def read_cfg(name):
    params = {}
    for line in (CFG_DIR / f"{name}.f").read_text().splitlines():
        m = re.match(r"\s*-G(\w+)=(\d+)", line)
        if m:
            params[m.group(1)] = int(m.group(2))
    return params


def detect_config(dut):
    n_queues = len(dut.irq_cq)
    axi_dw = len(dut.m_axi_wdata)
    for name in CONFIGS:
        params = read_cfg(name)
        if params["N_QUEUES"] == n_queues and params["AXI_DW"] == axi_dw:
            return name, params
    raise RuntimeError(f"no shipped configuration has {n_queues} queues and {axi_dw}-bit AXI")


def units_in_build():
    """Unit folders named in rtl/ers.f (regs, qm, dm, rc, prof, enc, syn, era, kes, csee, cbuf,
    dbg)."""
    units = set()
    for line in (ROOT / "rtl" / "ers.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        m = re.match(r"(\w+)/ers_\w+\.sv$", line)
        if m and m.group(1) != "common":
            units.add(m.group(1))
    return units


DECODE_UNITS = ("regs", "qm", "dm", "rc", "prof", "syn", "era", "kes", "csee", "cbuf")
ENCODE_UNITS = ("regs", "qm", "dm", "rc", "prof", "enc")
# The rebuild path adds the rebuild unit between the erasure unit and the solver bank.
REBUILD_UNITS = DECODE_UNITS + ("rbd",)


def require_units(*units):
    missing = [u for u in units if u not in units_in_build()]
    if missing:
        raise AssertionError(f"cannot run: unit(s) {', '.join(missing)} not in rtl/ers.f yet")


def results_dir():
    """The simulation's build folder (where cocotb writes its results file): figures and other
    outputs of a test go there, never into the repository (the simulator runs in the bench's
    source folder)."""
    res = os.environ.get("COCOTB_RESULTS_FILE")
    return Path(res).resolve().parent if res else Path.cwd()
