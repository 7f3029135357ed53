"""Error injection after the packer (INJ_* registers): for each case a decode job is run with
the injection armed, and the model decodes the received codewords with the injection applied
(dv/model/dbg_model.py: lane l of beat b is transmission index b*P+l-z), so the scoreboard
checks that the injected symbols were corrected (the output is the transmitted codeword) and
counted (status records, completion counts), and CW_INJECTED counts the codewords that got at
least one injected lane:
  * the first beat: the front-pad lane 0 (nothing injected there) and the first transmitted
    symbol; the first beat's last lane;
  * the last beat: its last lane (the last parity symbol) and its first lane;
  * a beat past the codeword's last (nothing injected, not counted);
  * a GF(2^8) mask of bits 9:8 only (no lane changed, not counted);
  * ERASE: the injected lanes flagged as erasures (n_erasures counts them);
  * selection by tag with EVERY (every codeword of that job, none of another job), by codeword
    index, and one-shot (ARM clears after the first selected codeword, INJ_CTRL reads it);
  * a GF(2^10) profile with a 10-bit mask; in GF(2^8) mask bits 9:8 are ignored.
The memory source is never changed: injection is inside the engine."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, require_units
from env.dbg_access import MonitorAccess
from env.dbg_traffic import codeword_plan, decode_era_job
from env.regmap import M
from model.dbg_model import inject_codeword
from model.top_model import expect_decode_job


class InjectCheckError(AssertionError):
    pass


@pyuvm.test()
class DbgInjectTest(ErsBaseTest):
    budget_cycles = 1_500_000

    async def body(self):
        require_units(*DECODE_UNITS, "dbg")
        env = self.env
        rng = env.rng
        P = env.params["P"]
        await self.bring_up(queues=(0,), sq_size=8, cq_size=8)
        mon = MonitorAccess(env)
        tag = iter(range(0x6000, 0x7000))
        errs = []

        def last_beat(prof):
            return (prof.n + (-prof.n) % P) // P - 1

        async def run_case(what, prof_idx, plan, inj, select=lambda c, job: True,
                           count_expected=None):
            """inj: dict(lanes, beat, sym, erase, every, tag, index) for MonitorAccess.inject;
            select(c, job): whether codeword c is selected (the model's view)."""
            prof = env.profiles[prof_idx]
            job = decode_era_job(env, 0, next(tag), prof_idx, plan)
            if inj.get("tag") == "self":
                inj = dict(inj, tag=job.tag)
            rx, fl, n_hit = [], [], 0
            one_shot_done = False
            for c in range(len(plan)):
                r, f = job.received[c], job.erasure_flags[c]
                if select(c, job) and not one_shot_done:
                    r, f, hit = inject_codeword(prof, P, r, f, inj["lanes"], inj["beat"],
                                                inj["sym"], inj.get("erase", False))
                    n_hit += bool(hit)
                    one_shot_done = not inj.get("every", False)
                rx.append(r)
                fl.append(f)
            exp = expect_decode_job(0, job.tag, job.desc, prof, rx, fl)
            exp.src, exp.dst = job.src, job.dst
            exp.injected = job.injected
            await mon.inject(inj["lanes"], inj["beat"], inj["sym"], tag=inj.get("tag"),
                             index=inj.get("index"), every=inj.get("every", False),
                             erase=inj.get("erase", False))
            await mon.snap()
            env.logger.info(f"case: {what}")
            await self.run_jobs(0, [exp])
            await mon.snap()
            got = (await mon.read_counters(["CW_INJECTED"]))["CW_INJECTED"]
            want = n_hit if count_expected is None else count_expected
            if got != want:
                errs.append(f"{what}: CW_INJECTED {got}, expected {want}")
            ctrl = await mon.rd(M["R_INJ_CTRL"])
            armed = ctrl >> M["INJ_ARM_BIT"] & 1
            if armed != int(inj.get("every", False)) and n_hit:
                errs.append(f"{what}: INJ_CTRL 0x{ctrl:x} after the job (ARM "
                            f"{'kept' if armed else 'cleared'})")
            await mon.inject_off()
            env.logger.info(f"{what}: {n_hit} codewords injected, records "
                            f"{[(r.n_errors, r.n_erasures, r.uncorrectable) for r in exp.records]}")

        p0 = env.profiles[0]
        t = p0.t
        lb = last_beat(p0)
        one = [codeword_plan(rng, p0, 1, 0)]
        await run_case("first beat, pad lane and first symbol", 0, one,
                       {"lanes": 0b11, "beat": 0, "sym": 0x3A5})
        await run_case("first beat, last lane", 0, one, {"lanes": 1 << (P - 1), "beat": 0,
                                                         "sym": 0x01})
        await run_case("last beat, first and last lanes", 0, [codeword_plan(rng, p0, t - 2, 0)],
                       {"lanes": 1 | 1 << (P - 1), "beat": lb, "sym": 0xFF})
        await run_case("beat past the codeword", 0, one, {"lanes": (1 << P) - 1,
                                                          "beat": lb + 1, "sym": 0x5A},
                       count_expected=0)
        await run_case("a mask of bits 9:8 only in GF(2^8): nothing changed, not counted", 0,
                       one, {"lanes": 0b11, "beat": 1, "sym": 0x300}, count_expected=0)
        await run_case("erase", 0, [codeword_plan(rng, p0, 1, 2)],
                       {"lanes": 0b1100, "beat": 5, "sym": 0x33, "erase": True})
        three = [codeword_plan(rng, p0, rng.randint(0, t - 1), 0) for _ in range(3)]
        await run_case("by tag, every codeword", 0, three,
                       {"lanes": 0b10, "beat": 3, "sym": 0x80, "every": True, "tag": "self"})
        await run_case("by tag, another job", 0, three,
                       {"lanes": 0b10, "beat": 3, "sym": 0x80, "every": True, "tag": 0x5FFF},
                       select=lambda c, job: False)
        await run_case("by index 1", 0, three,
                       {"lanes": 1 << (P - 2), "beat": 2, "sym": 0x11, "index": 1},
                       select=lambda c, job: c == 1)
        await run_case("one-shot", 0, three, {"lanes": 0b100, "beat": 1, "sym": 0x7})
        p1 = env.profiles[1]
        await run_case("GF(2^10), first and last beats", 1, [codeword_plan(rng, p1, 1, 1)],
                       {"lanes": 0b1, "beat": last_beat(p1), "sym": 0x3FF})
        await run_case("GF(2^10), first beat", 1, [codeword_plan(rng, p1, 0, 0)],
                       {"lanes": 0b1001, "beat": 0, "sym": 0x2C1})
        if errs:
            raise InjectCheckError(f"{len(errs)} injection cases failed: " + "; ".join(errs))
        await self.finish()
