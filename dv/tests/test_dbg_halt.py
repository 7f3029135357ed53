"""Halt on failure, with readout through the debug window and resume:
  * ANY mode: a decode job whose first codeword has errors and bitmap erasures, followed by an
    encode job and another decode job, all submitted at once. The first decision halts:
    HALT_STATUS HALTED, SNAP_VALID and SNAP_MATCH, STATUS.HALTED, IRQ_STATUS.HALT and irq_halt
    (enabled) rise, HALT_CTRL.ARM clears; while halted no data beat of the halting codeword
    or any later one is written. The snapshot is compared with galois, computed from the
    codeword the test built (never from the design): syndromes S_j = r(alpha^(fcr+j)) (zero
    from n-k on), errata syndromes (coefficients e..e+n-k-1 of S*Gamma) and the erasure
    locator Gamma exactly; the error locator sigma (prod over the error positions, not the
    erasures, of 1 + X x; zero above its degree up to 2*T_MAX) and the errata evaluator
    (coefficient n-k+j of sigma*Gamma*S) up to one common nonzero factor, the same ratio for
    every coefficient of both; HALT_DEC (decision, counts, FAIL and OVERFLOW clear, the error
    locator degree = the number of errors), HALT_CTX, HALT_TAG and HALT_ERA against the
    model's decision. HALT_RESUME releases it: every codeword is written once, correct, and
    the data writes leave in codeword order (no codeword lost, duplicated or reordered);
    HALT_CYCLES counted the halt.
  * uncorrectable mode: a job whose second codeword has t+1 errors and two erasures halts on
    that codeword only (the first, correctable, passes): syndromes, errata syndromes and
    erasure locator against galois, decision, reason and the FAIL and OVERFLOW bits against
    the model. Sigma and the evaluator are checked only where the specification defines them:
    without a degree failure sigma is the unique shortest recurrence of the errata syndromes
    (galois's Berlekamp-Massey), with its degree in HALT_DEC; after a degree failure they are
    not checked. After the resume the codeword is written unmodified and the job completes
    with its uncorrectable count."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.dbg_access import MonitorAccess, fast_registers, normal_clocks
from env.dbg_traffic import codeword_plan, decode_era_job, enc_job
from env.reg_checks import settle_irq
from env.regmap import M, R
from model.dbg_model import check_halt_snapshot, halt_expect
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
            h = halt_expect(prof, job.received[c], job.erasure_flags[c], job.injected[c])
            errs.extend(f"{what}: {m}" for m in check_halt_snapshot(
                snap, h, rec, want_ok, len(job.injected[c]), env.params["T_MAX"], gf.mul,
                gf.inv))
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
                                                  codeword_plan(rng, prof, t + 1, 2),
                                                  codeword_plan(rng, prof, 0, 0)])
        if not job4.records[1].uncorrectable or job4.records[0].uncorrectable:
            env.logger.info("model decodes t+1 errors and 2 erasures: part skipped")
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
