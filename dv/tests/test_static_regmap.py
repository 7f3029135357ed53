"""The C register header sw/ers_regs.h against the SystemVerilog packages: every register
offset, range, stride, value and bit of ers_reg_pkg; every opcode, status, reason, stream and
channel code of ers_pkg; the byte offsets and bits of the descriptor, completion entry and
status record against ers_pkg's bit positions and status_rec_t."""

import re

import cocotb

from env.regmap import R
from model.top_model import PKG, PKGC, REG_PKG, read_sv_constants

BIT_INDEX = re.compile(r"^(CTRL_|STATUS_|IRQ_|ERR_|QCTRL_|QSTATUS_)")


def struct_fields(text, name):
    """LSB and width of each field of a packed struct (declared MSB first)."""
    body = re.search(r"typedef struct packed \{(.*?)\}\s*" + name, text, re.S).group(1)
    fields = []
    for line in body.splitlines():
        line = line.split("//")[0].strip()
        m = re.match(r"(?:logic\s*(?:\[(\d+):(\d+)\])?|(\w+_e))\s+(\w+);", line)
        if m:
            width = int(m.group(1)) - int(m.group(2)) + 1 if m.group(1) else 1
            if m.group(3):
                width = {"unc_reason_e": 3}[m.group(3)]
            fields.append((m.group(4), width))
    out, lsb = {}, 0
    for fname, width in reversed(fields):
        out[fname] = (lsb, width)
        lsb += width
    return out


@cocotb.test()
async def static_regmap(dut):
    errs = []
    regc = read_sv_constants(REG_PKG)
    for name, val in regc.items():
        if name == "REG_AW":
            continue
        hname = f"ERS_{name}"
        if name in ("QUEUE_STRIDE", "PROF_STRIDE", "N_ERR_CAUSES"):
            want = val
        elif BIT_INDEX.match(name):
            want = 1 << val
        else:
            want = val
        if hname not in R:
            errs.append(f"{hname} missing from the header")
        elif R[hname] != want:
            errs.append(f"{hname} = 0x{R[hname]:x}, package gives 0x{want:x}")
    for prefix in ("OP_", "CPL_", "UNC_", "RS_", "WC_", "PS_"):
        for name, val in PKGC.items():
            if name.startswith(prefix) and not name.endswith(("_LSB", "_BYTES", "_W")) and \
                    name not in ("CPL_WRSIDE", "CPL_PHASE"):
                if R.get(f"ERS_{name}") != val:
                    errs.append(f"ERS_{name} = {R.get(f'ERS_{name}')}, package gives {val}")
    # descriptor
    for f in ("SRC0", "SRC1", "SRC2", "BMP", "DST"):
        if R[f"ERS_DESC_{f}_BYTE"] * 8 != PKGC[f"DESC_{f}_LSB"]:
            errs.append(f"descriptor {f} byte offset")
    checks = [
        (R["ERS_DESC_OPCODE_BYTE"] * 8, PKGC["DESC_OPCODE_LSB"], "opcode"),
        (R["ERS_DESC_COPIES_SHIFT"], PKGC["DESC_COPIES_LSB"], "copies"),
        (R["ERS_DESC_FLAG_BITMAP"], 1 << PKGC["DESC_FLAG_BITMAP"], "bitmap flag"),
        (R["ERS_DESC_FLAG_IRQ"], 1 << PKGC["DESC_FLAG_IRQ"], "irq flag"),
        (R["ERS_DESC_FLAG_STRICT"] << 8, 1 << PKGC["DESC_FLAG_STRICT"], "strict vote flag"),
        (R["ERS_DESC_PROF_BYTE"] * 8, PKGC["DESC_PROF_LSB"], "profile"),
        (R["ERS_DESC_COUNT_BYTE"] * 8, PKGC["DESC_COUNT_LSB"], "count"),
        (R["ERS_DESC_TAG_BYTE"] * 8, PKGC["DESC_TAG_LSB"], "tag"),
        (R["ERS_DESC_ADDR_BYTES"] * 8, PKGC["DESC_ADDR_W"], "address width"),
        (R["ERS_DESC_BYTES"], PKGC["DESC_BYTES"], "descriptor size"),
        (R["ERS_CPL_BYTES"], PKGC["CPL_BYTES"], "completion size"),
        (R["ERS_CPL_TAG_BYTE"] * 8, PKGC["CPL_TAG_LSB"], "cpl tag"),
        (R["ERS_CPL_STATUS_BYTE"] * 8, PKGC["CPL_STATUS_LSB"], "cpl status"),
        (R["ERS_CPL_QUEUE_BYTE"] * 8, PKGC["CPL_QUEUE_LSB"], "cpl queue"),
        (R["ERS_CPL_SQHEAD_BYTE"] * 8, PKGC["CPL_SQHEAD_LSB"], "cpl sq head"),
        (R["ERS_CPL_NCW_BYTE"] * 8, PKGC["CPL_NCW_LSB"], "cpl codewords"),
        (R["ERS_CPL_NSYM_BYTE"] * 8, PKGC["CPL_NSYM_LSB"], "cpl symbols"),
        (R["ERS_CPL_NUNC_BYTE"] * 8, PKGC["CPL_NUNC_LSB"], "cpl uncorrectable"),
        (R["ERS_CPL_ERR_BYTE"] * 8 + R["ERS_CPL_RESP_SHIFT"], PKGC["CPL_RESP_LSB"], "cpl resp"),
        (R["ERS_CPL_ERR_BYTE"] * 8 + R["ERS_CPL_STREAM_SHIFT"], PKGC["CPL_STREAM_LSB"],
         "cpl stream"),
        (R["ERS_CPL_ERR_BYTE"] * 8 + R["ERS_CPL_WRSIDE"].bit_length() - 1, PKGC["CPL_WRSIDE"],
         "cpl write side"),
        (R["ERS_CPL_PHASE_BYTE"] * 8 + R["ERS_CPL_PHASE"].bit_length() - 1, PKGC["CPL_PHASE"],
         "cpl phase"),
        (R["ERS_REC_BYTES"], PKGC["REC_BYTES"], "record size"),
    ]
    rec = struct_fields(PKG.read_text(), "status_rec_t")
    checks += [
        (R["ERS_REC_CW_IDX_BYTE"] * 8, rec["cw_idx"][0], "record cw_idx"),
        (R["ERS_REC_NERR_BYTE"] * 8, rec["n_errors"][0], "record n_errors"),
        (R["ERS_REC_NERA_BYTE"] * 8, rec["n_erasures"][0], "record n_erasures"),
        (R["ERS_REC_FLAGS_BYTE"] * 8, rec["uncorrectable"][0], "record uncorrectable"),
        (R["ERS_REC_FLAGS_BYTE"] * 8 + R["ERS_REC_REASON_SHIFT"], rec["reason"][0],
         "record reason"),
        (sum(w for _, w in rec.values()), 64, "record width"),
    ]
    for got, want, what in checks:
        if got != want:
            errs.append(f"{what}: header gives {got}, package {want}")
    dut._log.info(f"{len(R)} header macros compared with {len(regc)} register-package and "
                  f"{len(PKGC)} package constants")
    assert not errs, "header and packages differ: " + "; ".join(errs)
