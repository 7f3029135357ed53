"""Dispatch checks of the rebuild opcode (architecture, "Rebuild path", descriptor errors at
dispatch; memory formats, descriptor n_list and completion status 9): a rebuild descriptor whose
list length n_list plus the profile's punctured count p exceeds n-k, or whose position list
address (the bitmap address field) is odd, completes with BAD_LIST, zero counts, zero response,
stream and write bits, and moves no data (no read of its list or source, no write of its
destination). Cases: n_list = n-k+1 and 63 on an unpunctured profile; n_list = n-k-p+1 on a
punctured profile written through the profile registers (the punctured positions count against
n-k); an odd address with n_list = 0, 1 and n-k (a list that fits); the bitmap flag and a copy
count set (ignored for rebuild). The list checks come after the others: count 0 gives
BAD_COUNT, a profile past the table or not valid BAD_PROFILE, whatever the list; opcode 5 is
still invalid. The jobs are interleaved with valid decode jobs, which complete normally and in
order. The trace records each refused job's JOB_DISPATCHED event with encode 0 and check status
9 in word 2 bits 31:24 (monitor chapter, trace events); ERR_CAUSE.JOB is set."""

from dataclasses import dataclass

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.regmap import R
from env.reg_checks import RegCheckError
from env.stimulus import decode_job
from model.dbg_model import TEV
from model.top_model import PKGC, Descriptor, JobExpect, Profile

OP_REBUILD = PKGC["OP_REBUILD"]
BAD_LIST = PKGC["CPL_BAD_LIST"]


@dataclass
class RebuildDescriptor(Descriptor):
    """A descriptor with the rebuild list length field (bits 53:48) set."""
    n_list: int = 0

    def pack(self):
        v = int.from_bytes(super().pack(), "little")
        v |= (self.n_list & ((1 << PKGC["DESC_NLIST_W"]) - 1)) << PKGC["DESC_NLIST_LSB"]
        return v.to_bytes(PKGC["DESC_BYTES"], "little")


@pyuvm.test()
class RbdDescChecksTest(ErsBaseTest):
    budget_cycles = 1_000_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        await self.bring_up()
        npf = env.params["N_PROFILES"]
        t_max = env.params["T_MAX"]
        prof0 = env.profiles[0]
        # Profile 1 rewritten as a punctured GF(2^8) code with n-k = 2*T_MAX, p = 3.
        pp = Profile(0, 255, 255 - 2 * t_max, fcr=1, punct=3)
        if not await env.drv.set_profile(1, pp):
            raise AssertionError(f"{pp.name()} refused by the commit check")
        env.profiles[1] = pp
        area = env.memmap.data(256, "refused rebuild source, list and destination", misalign=0)
        nk0 = prof0.nk
        # (profile, count, n_list, list address offset, bitmap flag, copies, status)
        cases = [
            (0, 1, nk0 + 1, 0, False, 0, BAD_LIST),
            (0, 2, 63, 0, False, 0, BAD_LIST),
            (1, 1, pp.nk - pp.punct + 1, 0, False, 0, BAD_LIST),
            (1, 3, pp.nk, 64, False, 0, BAD_LIST),
            (0, 1, 0, 1, False, 0, BAD_LIST),
            (0, 1, 1, 33, False, 0, BAD_LIST),
            (0, 4, nk0, 127, False, 0, BAD_LIST),
            (1, 1, pp.nk - pp.punct, 3, False, 0, BAD_LIST),
            (0, 1, nk0 + 1, 0, True, 3, BAD_LIST),
            (0, 0, nk0 + 1, 1, False, 0, PKGC["CPL_BAD_COUNT"]),
        ]
        invalid = [p for p in range(npf) if p not in env.profiles]
        if invalid:
            cases.append((invalid[0], 1, 63, 1, False, 0, PKGC["CPL_BAD_PROFILE"]))
        if npf < 8:
            cases.append((npf, 1, 63, 1, False, 0, PKGC["CPL_BAD_PROFILE"]))
        jobs = []
        refused = []
        for i, (pidx, count, n_list, off, bmp_flag, copies, status) in enumerate(cases):
            tag = 0x6A0 + i
            desc = RebuildDescriptor(OP_REBUILD, pidx, count, tag, src0=area, src1=area,
                                     src2=area, bmp=area + off, dst=area, copies=copies,
                                     bitmap=bmp_flag, n_list=n_list)
            job = JobExpect(queue=0, tag=tag, desc=desc, prof=env.profiles.get(pidx, prof0),
                            status=status)
            jobs.append(job)
            refused.append(job)
            if i % 3 == 2:
                jobs.append(decode_job(env, 0, 0x6E0 + i, 0, [env.rng.randint(0, prof0.t)]))
        bad_op = Descriptor(5, 0, 1, 0x6DF, src0=area, dst=area)
        jobs.append(JobExpect(queue=0, tag=0x6DF, desc=bad_op, prof=prof0,
                              status=PKGC["CPL_BAD_OPCODE"]))
        refused.append(jobs[-1])
        mon = MonitorAccess(env)
        await mon.trace_clear()
        await mon.trace_ctrl(enable=True, stop_full=True, types=[TEV["JOB_DISPATCHED"]])
        await self.run_jobs(0, jobs)
        await self.finish()
        errs = []
        nb = env.params["AXI_DW"] // 8
        touched = [f"{kind} ID {b.id} 0x{b.addr:x}" for kind, lst in (("AR", env.monitor.ar),
                                                                    ("AW", env.monitor.aw))
                   for b in lst
                   if (b.addr // nb) * nb < area + 256 and (b.addr // nb + b.len + 1) * nb > area]
        if touched:
            errs.append(f"refused rebuild descriptors moved data: {touched[:4]}")
        st = await mon.trace_status()
        entries = await mon.read_trace(st)
        if st["wrapped"] or len(entries) < len(jobs):
            errs.append(f"trace holds {len(entries)} entries (wrapped {st['wrapped']}), "
                        f"{len(jobs)} dispatches expected")
        disp = {(e.queue, e.tag): e for e in entries if e.type == TEV["JOB_DISPATCHED"]}
        for job in refused:
            d = job.desc
            want = (d.count & 0xFFFF) | (d.prof & 7) << 20 | job.status << 24
            e = disp.get((0, job.tag))
            if e is None:
                errs.append(f"no JOB_DISPATCHED event for tag 0x{job.tag:04x}")
            elif e.w2 != want:
                errs.append(f"JOB_DISPATCHED of tag 0x{job.tag:04x}: word 2 0x{e.w2:08x}, "
                            f"expected 0x{want:08x} (encode 0, check status {job.status})")
        if errs:
            raise AssertionError("; ".join(errs))
        cause = await env.regs.rd(R["ERS_R_ERR_CAUSE"])
        if not cause & R["ERS_ERR_JOB"]:
            raise RegCheckError(f"after error completions: ERR_CAUSE 0x{cause:x}, JOB expected")
        await env.regs.wr(R["ERS_R_ERR_CAUSE"], R["ERS_ERR_JOB"])
