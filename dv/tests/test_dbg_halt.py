"""Halt on failure, with readout through the debug window and resume:
  * ANY mode: a decode job whose first codeword has errors and bitmap erasures, followed by an
    encode job and another decode job, all submitted at once. The first decision halts:
    HALT_STATUS HALTED, SNAP_VALID and SNAP_MATCH, STATUS.HALTED, IRQ_STATUS.HALT and irq_halt
    (enabled) rise, HALT_CTRL.ARM clears; while halted no data beat of the halting codeword
    or any later one is written. The snapshot is compared with galois, computed from the
    codeword the test built (never from the design): syndromes S_j = r(alpha^(fcr+j)) (zero
    from n-k on), errata syndromes (coefficients e..e+n-k-1 of S*Gamma), the erasure locator Gamma, the
    errata locator Lambda and the high-order evaluator (coefficient n-k+j of Lambda*S), those
    two up to one common nonzero factor; HALT_CTX, HALT_TAG, HALT_DEC and HALT_ERA against the
    model's decision. HALT_RESUME releases it: every codeword is written once, correct, and
    the data writes leave in codeword order (no codeword lost, duplicated or reordered);
    HALT_CYCLES counted the halt.
  * uncorrectable mode: a job whose second codeword has t+1 errors halts on that codeword
    only (the first, correctable, passes): syndromes, modified syndromes and erasure locator
    against galois, decision and reason against the model; after the resume the codeword is
    written unmodified and the job completes with its uncorrectable count."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.dbg_traffic import codeword_plan, decode_era_job, enc_job
from env.reg_checks import settle_irq
from env.regmap import M, R
from model.dbg_model import halt_expect, same_up_to_scale
from model.top_model import GF, PKGC


class HaltCheckError(AssertionError):
    pass


@pyuvm.test()
class DbgHaltTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        dut = env.dut
        await fast_registers(env)
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        mon = MonitorAccess(env)
        t2 = 2 * env.params["T_MAX"]
        prof = env.profiles[0]
        t = prof.t
        gf = GF(prof.m)
        errs = []
        await env.regs.wr(R["ERS_R_IRQ_ENABLE"], R["ERS_IRQ_HALT"])

        async def wait_halted(limit=20000):
            waited = 0
            while not (await mon.halt_status())["halted"]:
                await env.clk.core_cycles(50)
                waited += 50
                if waited > limit:
                    raise HaltCheckError(f"no halt within {limit} cycles")
            return env.monitor.cycle

        def data_beats_between(a, b):
            return [w for w in env.monitor.w if w.id == PKGC["WC_DATA"] and a <= w.cycle < b]

        async def check_halted(what, job, c, want_ok):
            st = await mon.halt_status()
            if (st["halted"], st["snap_valid"], st["snap_match"]) != (1, 1, 1):
                errs.append(f"{what}: HALT_STATUS {st}")
            gst = await env.regs.rd(R["ERS_R_STATUS"])
            if not gst & R["ERS_STATUS_HALTED"]:
                errs.append(f"{what}: STATUS 0x{gst:x} without HALTED")
            irq = await env.regs.rd(R["ERS_R_IRQ_STATUS"])
            if not irq & R["ERS_IRQ_HALT"]:
                errs.append(f"{what}: IRQ_STATUS 0x{irq:x} without HALT")
            await settle_irq(dut)
            if int(dut.irq_halt.value) != 1:
                errs.append(f"{what}: irq_halt low with the halt pending and enabled")
            ctrl = await mon.rd(M["R_HALT_CTRL"])
            if ctrl & (1 << M["HALT_ARM_BIT"]):
                errs.append(f"{what}: HALT_CTRL.ARM still set after the halt")
            snap = await mon.halt_snapshot()
            rec = job.records[c]
            if snap["ctx"]["cw_idx"] != c or snap["ctx"]["queue"] != 0 or \
                    snap["ctx"]["prof"] != job.desc.prof or snap["tag"] != job.tag:
                errs.append(f"{what}: HALT_CTX {snap['ctx']} tag 0x{snap['tag']:x}, expected "
                            f"codeword {c} of job 0x{job.tag:x}")
            d = snap["dec"]
            if d["ok"] != int(want_ok) or d["reason"] != rec.reason or \
                    (want_ok and (d["n_err"], d["n_era"]) != (rec.n_errors, rec.n_erasures)):
                errs.append(f"{what}: HALT_DEC {d}, model record {rec}")
            errs_pos = job.injected[c]
            h = halt_expect(prof, job.received[c], job.erasure_flags[c], errs_pos)
            pad = [0] * t2
            if snap["SYND"] != (h.syndromes + pad)[:t2]:
                errs.append(f"{what}: syndromes {snap['SYND']}, galois {h.syndromes}")
            if snap["TSYN"] != (h.modified + pad)[:t2]:
                errs.append(f"{what}: modified syndromes {snap['TSYN']}, galois {h.modified}")
            if snap["GAMMA"] != (h.erasure_locator + pad)[:t2 + 1]:
                errs.append(f"{what}: erasure locator {snap['GAMMA']}, galois "
                            f"{h.erasure_locator}")
            if snap["era"]["count"] != h.n_erasures or snap["era"]["overflow"]:
                errs.append(f"{what}: HALT_ERA {snap['era']}, {h.n_erasures} erasures")
            if want_ok:
                c_l = same_up_to_scale(snap["LAMBDA"], h.locator, gf.mul, gf.inv)
                high = h.evaluator_high
                c_o = same_up_to_scale(snap["OMEGA"], (high + pad)[:t2], gf.mul, gf.inv) \
                    if any(high) else (0 if not any(snap["OMEGA"]) else None)
                if c_l is None:
                    errs.append(f"{what}: locator {snap['LAMBDA']} is not a multiple of the "
                                f"galois errata locator {h.locator}")
                if c_o is None or (c_o and c_l and c_o != c_l):
                    errs.append(f"{what}: evaluator {snap['OMEGA']}, galois high-order "
                                f"evaluator {high} (locator factor {c_l}, evaluator {c_o})")
                if d["degree"] != h.degree:
                    errs.append(f"{what}: degree {d['degree']}, galois {h.degree}")
            return snap

        # ANY: the first decision halts.
        job1 = decode_era_job(env, 0, 0x4100, 0, [codeword_plan(rng, prof, 2, 3)]
                              + [codeword_plan(rng, prof, rng.randint(0, t), 0)
                                 for _ in range(3)])
        job2 = enc_job(env, 0, 0x4101, 0, 2)
        job3 = decode_era_job(env, 0, 0x4102, 0, [codeword_plan(rng, prof, 1, 0)
                                                 for _ in range(3)])
        await mon.snap()
        await mon.halt_arm(any_cw=True)
        await env.drv.submit(0, [job1, job2, job3])
        halted_at = await wait_halted()
        await env.clk.core_cycles(300)
        await check_halted("ANY mode", job1, 0, True)
        held = data_beats_between(halted_at, env.monitor.cycle)
        if held:
            errs.append(f"ANY mode: {len(held)} data beats written while halted")
        await mon.halt_resume()
        await env.drv.run_until_done([0], interval=100)
        st = await mon.halt_status()
        if st["halted"]:
            errs.append(f"after HALT_RESUME: HALT_STATUS {st}")
        await env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_HALT"])
        await settle_irq(dut)
        if int(dut.irq_halt.value):
            errs.append("irq_halt high after the W1C of IRQ_STATUS.HALT")
        await mon.snap()
        hc = (await mon.read_counters(["HALT_CYCLES"]))["HALT_CYCLES"]
        if hc < 300:
            errs.append(f"HALT_CYCLES {hc} for a halt of more than 300 cycles")
        # Release order: the first data beat of every codeword, in dispatch order.
        firsts = []
        for job in (job1, job2, job3):
            for c in range(job.desc.count):
                w = env.monitor.w_beat_with(job.dst + c * prof.cw_bytes, PKGC["WC_DATA"])
                firsts.append(w.cycle if w else None)
        if None in firsts or firsts != sorted(firsts):
            errs.append(f"codewords released out of order or missing: {firsts}")

        # Uncorrectable only: the second codeword of the job halts.
        job4 = decode_era_job(env, 0, 0x4200, 0, [codeword_plan(rng, prof, 1, 0),
                                                  codeword_plan(rng, prof, t + 1, 0),
                                                  codeword_plan(rng, prof, 0, 0)])
        if not job4.records[1].uncorrectable or job4.records[0].uncorrectable:
            env.logger.info("model decodes t+1 errors within the radius: part skipped")
        else:
            await mon.halt_arm(any_cw=False)
            await env.drv.submit(0, [job4])
            await wait_halted()
            await check_halted("uncorrectable mode", job4, 1, False)
            await mon.halt_resume()
            await env.drv.run_until_done([0], interval=100)
            await env.regs.wr(R["ERS_R_IRQ_STATUS"], R["ERS_IRQ_HALT"])
        await env.regs.wr(R["ERS_R_IRQ_ENABLE"], 0)
        if errs:
            raise HaltCheckError(f"{len(errs)} halt mismatches: " + "; ".join(errs[:12]))
        await self.finish()
        await normal_clocks(env)
