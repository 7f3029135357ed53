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
    return [
        RegSpec("ID", R["ERS_R_ID"], R["ERS_ID_VALUE"], "RO", full),
        RegSpec("VERSION", R["ERS_R_VERSION"], R["ERS_VERSION_VALUE"], "RO", full),
        RegSpec("CONFIG0", R["ERS_R_CONFIG0"], c0, "RO", full),
        RegSpec("CONFIG1", R["ERS_R_CONFIG1"], c1, "RO", full),
        RegSpec("CTRL", R["ERS_R_CTRL"], 0, "RW", R["ERS_CTRL_ENABLE"]),
        RegSpec("STATUS", R["ERS_R_STATUS"], R["ERS_STATUS_IDLE"], "RO",
                R["ERS_STATUS_IDLE"] | R["ERS_STATUS_HALTED"], volatile=True),
        RegSpec("IRQ_STATUS", R["ERS_R_IRQ_STATUS"], 0, "W1C",
                R["ERS_IRQ_ERROR"] | R["ERS_IRQ_HALT"], volatile=True),
        RegSpec("IRQ_ENABLE", R["ERS_R_IRQ_ENABLE"], 0, "RW",
                R["ERS_IRQ_ERROR"] | R["ERS_IRQ_HALT"]),
        RegSpec("ERR_CAUSE", R["ERS_R_ERR_CAUSE"], 0, "W1C",
                (1 << R["ERS_N_ERR_CAUSES"]) - 1, volatile=True),
        RegSpec("CQ_IRQ_STATUS", R["ERS_R_CQ_IRQ_STATUS"], 0, "W1C", nq, volatile=True),
        RegSpec("CQ_IRQ_ENABLE", R["ERS_R_CQ_IRQ_ENABLE"], 0, "RW", nq),
        RegSpec("SCRATCH", R["ERS_R_SCRATCH"], 0, "RW", full),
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
    g = [0x0018, 0x001C, 0x002C, 0x003C, 0x0040, 0x0100, 0x0FFC]
    nq, npf = params["N_QUEUES"], params["N_PROFILES"]
    qs = [q_reg(0, 0x3C), q_reg(nq - 1, 0x3C)]
    if nq < 64:
        qs += [q_reg(nq, 0), q_reg(63, 0x3C)]
    ps = [p_reg(0, 0x1C), p_reg(npf - 1, 0x1C)]
    if npf < 128:
        ps += [p_reg(npf, 0), p_reg(127, 0x1C)]
    holes = [0x4000, 0x5A5C, 0x7FFC]
    return g + qs + ps + holes
