"""Register map of the engine as the test environment uses it: the offsets and fields of the C
header sw/ers_regs.h (the software's view), read from that file so that the tests and the
driver cannot drift apart; and the table of every global, queue and profile register with its
reset value and access type, computed for a configuration's parameters."""

import re
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "ers_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+(ERS_\w+)\s+(.+?)\s*(?:/\*.*)?$")


def _eval_c(expr, known):
    expr = re.sub(r"/\*.*?\*/", "", expr).strip()
    expr = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", expr)
    for name in sorted(known, key=len, reverse=True):
        expr = re.sub(rf"\b{name}\b", str(known[name]), expr)
    if not re.fullmatch(r"[0-9a-fA-Fx()<>|&~+\-* ]+", expr):
        raise ValueError(expr)
    return int(eval(expr, {"__builtins__": {}}))  # only integer arithmetic reaches here


def read_header(path=HEADER):
    """Object-like ERS_* macros with integer values."""
    vals = {}
    for line in Path(path).read_text().splitlines():
        m = _DEFINE.match(line)
        if not m or "(" in m.group(1):
            continue
        if re.match(r"ERS_\w+\(", line.split("#define", 1)[1].strip()):
            continue  # function-like macro
        try:
            vals[m.group(1)] = _eval_c(m.group(2), vals)
        except (ValueError, SyntaxError):
            pass
    return vals


R = read_header()


def q_reg(q, off):
    return R["ERS_RANGE_QUEUE"] + q * R["ERS_QUEUE_STRIDE"] + off


def p_reg(p, off):
    return R["ERS_RANGE_PROF"] + p * R["ERS_PROF_STRIDE"] + off


def field(value, name):
    """Field NAME of a register value, from its _SHIFT and _MASK macros."""
    return (value >> R[f"ERS_{name}_SHIFT"]) & R[f"ERS_{name}_MASK"]


def make_field(name, v):
    return (v & R[f"ERS_{name}_MASK"]) << R[f"ERS_{name}_SHIFT"]


def config_values(params):
    """Expected CONFIG0 and CONFIG1 for a parameter set."""
    c0 = (make_field("CONFIG0_P", params["P"]) | make_field("CONFIG0_T_MAX", params["T_MAX"])
          | make_field("CONFIG0_N_QUEUES", params["N_QUEUES"])
          | make_field("CONFIG0_N_SOLVERS", params["N_SOLVERS"])
          | make_field("CONFIG0_N_SLOTS", params["N_SLOTS"])
          | make_field("CONFIG0_N_PROFILES", params["N_PROFILES"]))
    c1 = (make_field("CONFIG1_AXI_BYTES", params["AXI_DW"] // 8)
          | make_field("CONFIG1_AXI_MAX_RD", params["AXI_MAX_RD"])
          | make_field("CONFIG1_AXI_MAX_WR", params["AXI_MAX_WR"])
          | make_field("CONFIG1_TRACE_LOG2", params["TRACE_DEPTH"].bit_length() - 1))
    return c0, c1


@dataclass
class RegSpec:
    name: str
    addr: int
    reset: int
    access: str  # RO, RW, W1C, WO, DB (doorbell: RW, writes start work), SC (self-clearing)
    mask: int  # bits that the access type applies to; other bits read as zero
    volatile: bool = False  # value may change by itself (status), reset value only after reset
    refuse: object = None  # RW: value -> True when the owner refuses the write (SLVERR, no
    #                        effect), from the owning unit's chapter


def global_regs(params):
    nq = (1 << params["N_QUEUES"]) - 1
    c0, c1 = config_values(params)
    full = 0xFFFFFFFF
    pace_ctrl = (R["ERS_PACE_BYTES_MASK"] << R["ERS_PACE_BYTES_SHIFT"]) | R["ERS_PACE_FIXED"]
    return [
        RegSpec("ID", R["ERS_R_ID"], R["ERS_ID_VALUE"], "RO", full),
        RegSpec("VERSION", R["ERS_R_VERSION"], R["ERS_VERSION_VALUE"], "RO", full),
        RegSpec("CONFIG0", R["ERS_R_CONFIG0"], c0, "RO", full),
        RegSpec("CONFIG1", R["ERS_R_CONFIG1"], c1, "RO", full),
        RegSpec("CTRL", R["ERS_R_CTRL"], 0, "RW", R["ERS_CTRL_ENABLE"]),
        RegSpec("STATUS", R["ERS_R_STATUS"], R["ERS_STATUS_IDLE"], "RO",
                R["ERS_STATUS_IDLE"] | R["ERS_STATUS_HALTED"], volatile=True),
        # Read pacing (Architecture, "Read-ahead allowance"): BYTES and FIXED.
        RegSpec("PACE_CTRL", R["ERS_R_PACE_CTRL"], 0, "RW", pace_ctrl),
        # ALLOW and LAT follow the copy-0 read bursts and PACE_CTRL: 0 from reset until the
        # first copy-0 burst (no job) with PACE_CTRL at its reset value, which is how every
        # test that takes this table reads it (each test starts from reset, the global
        # registers are checked before any job, and PACE_CTRL is restored before PACE_STATUS
        # is read). So it is not volatile: a write to it that changed it would be seen.
        RegSpec("PACE_STATUS", R["ERS_R_PACE_STATUS"], 0, "RO", full),
        RegSpec("IRQ_STATUS", R["ERS_R_IRQ_STATUS"], 0, "W1C",
                R["ERS_IRQ_ERROR"] | R["ERS_IRQ_HALT"], volatile=True),
        RegSpec("IRQ_ENABLE", R["ERS_R_IRQ_ENABLE"], 0, "RW",
                R["ERS_IRQ_ERROR"] | R["ERS_IRQ_HALT"]),
        RegSpec("ERR_CAUSE", R["ERS_R_ERR_CAUSE"], 0, "W1C",
                (1 << R["ERS_N_ERR_CAUSES"]) - 1, volatile=True),
        RegSpec("CQ_IRQ_STATUS", R["ERS_R_CQ_IRQ_STATUS"], 0, "W1C", nq, volatile=True),
        RegSpec("CQ_IRQ_ENABLE", R["ERS_R_CQ_IRQ_ENABLE"], 0, "RW", nq),
        RegSpec("SCRATCH", R["ERS_R_SCRATCH"], 0, "RW", full),
        # RAM parity (next release): the first parity error since reset or the last clear of
        # ERR_CAUSE.PARITY; zero until an error.
        RegSpec("PAR_CAPTURE", R["ERS_R_PAR_CAPTURE"], 0, "RO",
                (R["ERS_PARCAP_ADDR_MASK"] << R["ERS_PARCAP_ADDR_LSB"])
                | (R["ERS_PARCAP_RAM_MASK"] << R["ERS_PARCAP_RAM_LSB"])
                | 1 << R["ERS_PARCAP_VALID_BIT"], volatile=True),
    ]


def queue_regs(q):
    ring = R["ERS_Q_RING_MASK"]
    full = 0xFFFFFFFF
    coal = ((R["ERS_Q_COAL_COUNT_MASK"] << R["ERS_Q_COAL_COUNT_SHIFT"])
            | (R["ERS_Q_COAL_TIMEOUT_MASK"] << R["ERS_Q_COAL_TIMEOUT_SHIFT"]))
    spec = [
        ("SQ_BASE_LO", "ERS_Q_SQ_BASE_LO", 0, "RW", R["ERS_Q_SQ_BASE_LO_MASK"]),
        ("SQ_BASE_HI", "ERS_Q_SQ_BASE_HI", 0, "RW", full),
        ("SQ_SIZE", "ERS_Q_SQ_SIZE", 0, "RW", ring),
        ("SQ_TAIL", "ERS_Q_SQ_TAIL", 0, "DB", ring),
        ("SQ_HEAD", "ERS_Q_SQ_HEAD", 0, "RO", ring),
        ("CQ_BASE_LO", "ERS_Q_CQ_BASE_LO", 0, "RW", R["ERS_Q_CQ_BASE_LO_MASK"]),
        ("CQ_BASE_HI", "ERS_Q_CQ_BASE_HI", 0, "RW", full),
        ("CQ_SIZE", "ERS_Q_CQ_SIZE", 0, "RW", ring),
        ("CQ_HEAD", "ERS_Q_CQ_HEAD", 0, "DB", ring),
        ("CQ_TAIL", "ERS_Q_CQ_TAIL", 0, "RO", ring),
        ("CTRL", "ERS_Q_CTRL", 0, "RW", R["ERS_QCTRL_ENABLE"]),
        ("STATUS", "ERS_Q_STATUS", 0, "RO", R["ERS_QSTATUS_ACTIVE"] | R["ERS_QSTATUS_ABORT_DONE"],
         True),
        ("WEIGHT", "ERS_Q_WEIGHT", 1, "RW", R["ERS_Q_WEIGHT_MASK"]),
        ("ADDR_EXT", "ERS_Q_ADDR_EXT", 0, "RW", R["ERS_Q_ADDR_EXT_MASK"]),
        ("COAL", "ERS_Q_COAL", 0, "RW", coal),
    ]
    # The queue manager's chapter: a ring size below 2 is refused (the reset size 0 stands for
    # a ring never set up).
    small = lambda v: (v & ring) < 2  # noqa: E731
    out = []
    for item in spec:
        name, macro, reset, access, mask = item[:5]
        vol = item[5] if len(item) > 5 else False
        out.append(RegSpec(f"Q{q}_{name}", q_reg(q, R[macro]), reset, access, mask, vol,
                           small if name in ("SQ_SIZE", "CQ_SIZE") else None))
    return out


def profile_regs(p, prof):
    """prof: the shipped model.top_model.Profile of slot p, or None (reset invalid, zero)."""
    vals = (prof.field, prof.n, prof.k, prof.fcr, prof.punct) if prof else (0, 0, 0, 0, 0)
    nkf = R["ERS_P_NKF_MASK"]
    names = (("FIELD", "ERS_P_FIELD", R["ERS_P_FIELD_MASK"]), ("N", "ERS_P_N", nkf),
             ("K", "ERS_P_K", nkf), ("FCR", "ERS_P_FCR", nkf),
             ("PUNCT", "ERS_P_PUNCT", R["ERS_P_PUNCT_MASK"]))
    out = [RegSpec(f"P{p}_{n}", p_reg(p, R[m]), v, "RW", mask)
           for (n, m, mask), v in zip(names, vals)]
    out.append(RegSpec(f"P{p}_COMMIT", p_reg(p, R["ERS_P_COMMIT"]), 0, "WO", 0x1))
    state = R["ERS_PS_VALID"] if prof else R["ERS_PS_INVALID"]
    out.append(RegSpec(f"P{p}_STATE", p_reg(p, R["ERS_P_STATE"]), state, "RO",
                       R["ERS_P_STATE_MASK"] | R["ERS_P_STATE_LOCKED"]
                       | (R["ERS_P_STATE_USE_MASK"] << R["ERS_P_STATE_USE_SHIFT"]), True))
    return out


def unmapped_addresses(params):
    """Addresses that must answer SLVERR in every build (the monitor range and the debug window
    belong to the monitor and are not listed)."""
    g = [0x002C, 0x003C, 0x0044, 0x0100, 0x0FFC]
    nq, npf = params["N_QUEUES"], params["N_PROFILES"]
    qs = [q_reg(0, 0x3C), q_reg(nq - 1, 0x3C)]
    if nq < 64:
        qs += [q_reg(nq, 0), q_reg(63, 0x3C)]
    ps = [p_reg(0, 0x1C), p_reg(npf - 1, 0x1C)]
    if npf < 128:
        ps += [p_reg(npf, 0), p_reg(127, 0x1C)]
    holes = [0x4000, 0x5A5C, 0x7FFC]
    return g + qs + ps + holes


# ------------------------------------------------------------------------------------------
# monitor range and debug window (register map chapter, "Monitor range and debug window")
# ------------------------------------------------------------------------------------------
def _reg_pkg():
    from model.top_model import REG_PKG, read_sv_constants
    return read_sv_constants(REG_PKG)


M = _reg_pkg()  # ers_reg_pkg constants: monitor offsets, fields, counter indices, event types


def mbit(name):
    return 1 << M[name]


def cnt_addr(index, high=False):
    """Snapshot register of counter `index`: bits 31:0, or bits 47:32 with high."""
    return M["R_CNT_SNAP"] + M["CNT_STRIDE"] * index + (4 if high else 0)


def cnt_index(params):
    """Counter name -> index for a configuration (histogram bins and queue occupancy
    included)."""
    t = params["T_MAX"]
    idx = {n[4:]: v for n, v in M.items() if n.startswith("CNT_") and n not in
           ("CNT_STRIDE", "CNT_HIST", "CNT_OCC", "CNT_OCC_STRIDE", "CNT_SNAP", "CNT_PAR")}
    for b in range(t + 1):
        idx[f"HIST{b}"] = M["CNT_HIST"] + b
    idx["HIST_UNC"] = M["CNT_HIST"] + t + 1
    for q in range(params["N_QUEUES"]):
        base = M["CNT_OCC"] + M["CNT_OCC_STRIDE"] * q
        for k, name in enumerate(("SQ_OCC_SUM", "SQ_OCC_MAX", "CQ_OCC_SUM", "CQ_OCC_MAX")):
            idx[f"{name}{q}"] = base + k
    for r in range(R["ERS_N_PAR_RAMS"]):
        idx[f"PAR_ERR{r}"] = R["ERS_CNT_PAR"] + r  # parity errors of RAM r (par_ram_e)
    return idx


def rebuild_counter_index():
    """Indices of the rebuild counters: the register header's when it names them, else the
    specification's (architecture chapter, "Rebuild path": 25, 26, 27)."""
    from model.dbg_model import REBUILD_COUNTER_INDEX
    return {n: M.get(f"CNT_{n}", i) for n, i in REBUILD_COUNTER_INDEX.items()}


WIDE_COUNTERS = ("CYCLES", "SQ_OCC_SUM", "CQ_OCC_SUM")  # 48-bit counters (name prefixes)


def is_wide(name):
    return any(name.startswith(w) for w in WIDE_COUNTERS)


def trace_addr(i, word=0):
    return M["W_TRACE"] + M["TRC_ENTRY_BYTES"] * i + 4 * word


def window_addr(kind, j):
    """Halt snapshot coefficient j of kind SYND (syndromes), TSYN (errata syndromes), GAMMA
    (erasure locator), SIGMA (error locator) or OMEGA (errata evaluator)."""
    return M[f"W_{kind}"] + 4 * j


def monitor_regs(params):
    """Every monitor register with its reset value and access type."""
    p = params["P"]
    full = 0xFFFFFFFF
    trc_ctrl = (mbit("TRC_ENABLE_BIT") | mbit("TRC_STOP_FULL_BIT") | mbit("TRC_TRIG_UNC_BIT")
                | (0xFF << M["TRC_MASK_LSB"]))
    inj_ctrl = sum(mbit(b) for b in ("INJ_ARM_BIT", "INJ_EVERY_BIT", "INJ_BY_TAG_BIT",
                                      "INJ_BY_INDEX_BIT", "INJ_ERASE_BIT"))
    return [
        RegSpec("MON_CTRL", M["R_MON_CTRL"], 0, "WO", 0x1),
        RegSpec("MON_SNAP_COUNT", M["R_MON_SNAP_COUNT"], 0, "RO", full, volatile=True),
        RegSpec("TIMESTAMP", M["R_TIMESTAMP"], 0, "RO", full, volatile=True),
        RegSpec("TRC_CTRL", M["R_TRC_CTRL"], M["TRC_CTRL_RESET"], "RW", trc_ctrl),
        RegSpec("TRC_CLEAR", M["R_TRC_CLEAR"], 0, "WO", 0x1),
        RegSpec("TRC_POST", M["R_TRC_POST"], 0, "RW", 0xFFFF),
        RegSpec("TRC_STATUS", M["R_TRC_STATUS"], 0, "RO", full, volatile=True),
        RegSpec("TRC_DROPS", M["R_TRC_DROPS"], 0, "RO", full, volatile=True),
        RegSpec("INJ_CTRL", M["R_INJ_CTRL"], 0, "RW", inj_ctrl),
        RegSpec("INJ_TAG", M["R_INJ_TAG"], 0, "RW", 0xFFFF),
        RegSpec("INJ_INDEX", M["R_INJ_INDEX"], 0, "RW", 0xFFFF),
        RegSpec("INJ_BEAT", M["R_INJ_BEAT"], 0, "RW", 0x1FF),
        RegSpec("INJ_LANES", M["R_INJ_LANES"], 0, "RW", (1 << p) - 1),
        RegSpec("INJ_SYM", M["R_INJ_SYM"], 0, "RW", 0x3FF),
        RegSpec("HALT_CTRL", M["R_HALT_CTRL"], 0, "RW",
                mbit("HALT_ARM_BIT") | mbit("HALT_ANY_BIT")),
        RegSpec("HALT_RESUME", M["R_HALT_RESUME"], 0, "WO", 0x1),
        RegSpec("HALT_STATUS", M["R_HALT_STATUS"], 0, "RO", 0x7, volatile=True),
        RegSpec("HALT_CTX", M["R_HALT_CTX"], 0, "RO", full, volatile=True),
        RegSpec("HALT_TAG", M["R_HALT_TAG"], 0, "RO", 0xFFFF, volatile=True),
        RegSpec("HALT_DEC", M["R_HALT_DEC"], 0, "RO", full, volatile=True),
        RegSpec("HALT_ERA", M["R_HALT_ERA"], 0, "RO", 0x13F, volatile=True),
        # RAM parity injection (next release): reads the last value written, ARM as 0.
        RegSpec("PAR_INJ", M["R_PAR_INJ"], 0, "RW", PAR_INJ_MASK),
    ]


# PAR_INJ's fields that read back: RAM, ALL, COUNT (ARM reads as 0).
PAR_INJ_MASK = (R["ERS_PARCAP_RAM_MASK"] << M["PINJ_RAM_LSB"]
                | 1 << M["PINJ_ALL_BIT"] | 0xFF << M["PINJ_COUNT_LSB"])


def monitor_unmapped():
    """Monitor-range and window offsets that must answer SLVERR (read and write), and window
    addresses that are readable (writes answer SLVERR)."""
    holes = [0x300C, 0x3024, 0x302C, 0x3048, 0x304C, 0x306C, 0x3074, 0x3100, 0x33FC, 0x3800,
             0x3FFC, 0xC500, 0xFFFC]
    return holes


def pconst_addr(p, name, j=0):
    """Debug-window word of profile p's constant NAME (ERS_PC_<NAME>), entry j of a table."""
    return R["ERS_W_PCONST"] + p * R["ERS_PCONST_STRIDE"] + R[f"ERS_PC_{name}"] + 4 * j


# ------------------------------------------------------------------------------------------
# RAM parity (Architecture, "RAM parity"): register values
# ------------------------------------------------------------------------------------------
def par_capture(ram, addr):
    """PAR_CAPTURE of a captured error of RAM `ram` at word address `addr`."""
    return ((1 << R["ERS_PARCAP_VALID_BIT"]) | (ram << R["ERS_PARCAP_RAM_LSB"])
            | (addr << R["ERS_PARCAP_ADDR_LSB"]))


def par_inj(ram, count, all_=False, arm=True):
    """PAR_INJ value: invert the parity of the next `count` writes of RAM `ram` (byte 0's bit,
    or with all_ every byte's); without arm the RAM's wrappers are not loaded."""
    return ((ram << R["ERS_PINJ_RAM_LSB"]) | (int(all_) << R["ERS_PINJ_ALL_BIT"])
            | (count << R["ERS_PINJ_COUNT_LSB"]) | (int(arm) << R["ERS_PINJ_ARM_BIT"]))
