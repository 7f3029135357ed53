"""The C driver: compiled with gcc -fsyntax-only (C99, -Wall -Wextra -Werror -pedantic, no
-march), then a tiny host build against a register model (dv/tests/sw_host_check.c), whose
printout is compared with the Python side: CONFIG decoding for both configurations, the
register writes of a queue set-up and a submission, the packed descriptor (against the
reference model's packing), completion entry and status record unpacking; the read-ahead
allowance (register map, PACE_CTRL and PACE_STATUS): the writes of a fixed and of the measured
allowance, a fixed value past the BYTES field refused without a write, the cap (AXI_MAX_RD x
16 x AXI_DW/8 bytes from CONFIG1) and PACE_STATUS decoded into ALLOW and LAT."""

import random
import subprocess
import tempfile
from pathlib import Path

import cocotb

from env.config import read_cfg
from env.regmap import R, config_values, field, q_reg
from model.top_model import Completion, Descriptor, StatusRecord

ROOT = Path(__file__).resolve().parents[2]
CFLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", f"-I{ROOT / 'sw'}"]


def gcc(args):
    res = subprocess.run(["gcc"] + CFLAGS + args, capture_output=True, text=True)
    assert res.returncode == 0, "gcc failed:\n" + res.stdout + res.stderr


@cocotb.test()
async def static_sw_driver(dut):
    gcc(["-fsyntax-only", str(ROOT / "sw" / "ers_drv.c")])
    rng = random.Random(7)
    with tempfile.TemporaryDirectory() as tmp:
        exe = Path(tmp) / "sw_host_check"
        gcc(["-O1", str(ROOT / "sw" / "ers_drv.c"), str(ROOT / "dv" / "tests" /
                                                        "sw_host_check.c"), "-o", str(exe)])
        for cfg in ("enterprise", "boot", "wide"):
            params = read_cfg(cfg)
            c0, c1 = config_values(params)
            cpl_raw = bytearray(rng.randbytes(16))
            cpl_raw[15] |= 0x80  # phase 1: owned by software on the first pass
            rec_raw = rng.randbytes(8)
            pace_raw = rng.getrandbits(32)
            out = subprocess.run([str(exe), hex(c0), hex(c1), cpl_raw.hex(), rec_raw.hex(),
                                  hex(pace_raw)], capture_output=True, text=True,
                                 check=True).stdout
            lines = out.splitlines()
            kv = {}
            for line in lines:
                parts = line.split()
                if parts[0] == "rec":
                    kv["rec"] = dict(zip(parts[1::2], parts[2::2]))
                elif parts[0] in ("init", "setup", "submit", "poll", "pace_fixed",
                                  "pace_too_big", "pace_status"):
                    kv[parts[0]] = dict(zip(parts[2::2], parts[3::2])) | {"rc": parts[1]}
            init = kv["init"]
            want = {"p": params["P"], "t_max": params["T_MAX"], "queues": params["N_QUEUES"],
                    "profiles": params["N_PROFILES"], "axi_bytes": params["AXI_DW"] // 8,
                    "axi_max_rd": params["AXI_MAX_RD"]}
            for k, v in want.items():
                assert int(init[k]) == v, f"{cfg}: driver decoded {k} = {init[k]}, expected {v}"
            writes = [tuple(int(x, 16) for x in ln.split()[1:]) for ln in lines
                      if ln.startswith("W ")]
            sq, cq = 0x0000001234567840, 0x0000000000ABC010
            exp_writes = [(q_reg(1, R[o]), v) for o, v in (
                ("ERS_Q_SQ_BASE_LO", sq & 0xFFFFFFFF), ("ERS_Q_SQ_BASE_HI", sq >> 32),
                ("ERS_Q_SQ_SIZE", 4), ("ERS_Q_CQ_BASE_LO", cq & 0xFFFFFFFF),
                ("ERS_Q_CQ_BASE_HI", cq >> 32), ("ERS_Q_CQ_SIZE", 4), ("ERS_Q_WEIGHT", 3),
                ("ERS_Q_ADDR_EXT", 0xA5A5A5), ("ERS_Q_COAL", 0x00400002),
                ("ERS_Q_CTRL", R["ERS_QCTRL_ENABLE"]), ("ERS_Q_SQ_TAIL", 1),
                ("ERS_Q_CQ_HEAD", 1))]
            # Fixed allowance of 0x1234 bytes, then the measured one; the refused value past
            # the BYTES field writes nothing.
            exp_writes += [(R["ERS_R_PACE_CTRL"], R["ERS_PACE_FIXED"] | 0x1234),
                           (R["ERS_R_PACE_CTRL"], 0)]
            assert writes == exp_writes, f"{cfg}: register writes {writes}, expected {exp_writes}"
            assert kv["setup"]["rc"] == "0" and kv["setup"]["cq_zero"] == "1", kv["setup"]
            desc = Descriptor(opcode=3, prof=5, count=0xBEEF, tag=0x1234, src0=0x0102030405,
                              src1=0xA1A2A3A4A5, src2=0xFFFFFFFFFF, bmp=1, dst=0x8000000000,
                              copies=3, bitmap=True, irq=True, strict=True).pack().hex()
            got = [ln.split()[1] for ln in lines if ln.startswith("desc ")][0]
            assert got == desc, f"descriptor packed by C {got}, by the model {desc}"
            cpl = Completion.unpack(cpl_raw)
            poll = kv["poll"]
            for k, v in (("tag", cpl.tag), ("status", cpl.status), ("queue", cpl.queue),
                         ("sq_head", cpl.sq_head), ("n_cw", cpl.n_cw), ("n_sym", cpl.n_sym),
                         ("n_unc", cpl.n_unc), ("resp", cpl.resp), ("stream", cpl.stream),
                         ("wrside", cpl.wrside), ("phase", cpl.phase), ("cq_head", 1)):
                assert int(poll[k]) == v, f"completion {k}: C {poll[k]}, model {v}"
            rec = StatusRecord.unpack(rec_raw)
            for k, v in (("cw_idx", rec.cw_idx), ("n_errors", rec.n_errors),
                         ("n_erasures", rec.n_erasures), ("unc", rec.uncorrectable),
                         ("reason", rec.reason)):
                assert int(kv["rec"][k]) == v, f"record {k}: C {kv['rec'][k]}, model {v}"
            assert kv["pace_fixed"]["rc"] == "0", kv["pace_fixed"]
            assert kv["pace_too_big"]["rc"] == "-3", kv["pace_too_big"]  # ERS_ERR_INVAL
            pace = kv["pace_status"]
            cap = params["AXI_MAX_RD"] * 16 * params["AXI_DW"] // 8
            for k, v in (("allow", field(pace_raw, "PACE_ALLOW")),
                         ("lat", field(pace_raw, "PACE_LAT")), ("cap", cap)):
                assert int(pace[k]) == v, f"{cfg}: PACE_STATUS 0x{pace_raw:08x}: C {k} " \
                    f"{pace[k]}, expected {v}"
            dut._log.info(f"{cfg}: driver build and formats agree with the model")
