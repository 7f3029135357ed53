"""A write error in the middle of a long job (the architecture's error table: BRESP SLVERR/DECERR
fails the job, no new reads or writes for it, issued reads drained, completion after the drain,
other jobs never affected; queue manager chapter, "Errors and abort": the write engine cuts the
job from the cycle after the error's B response). The memory answers every read 2 cycles after
its AR and every write 2 cycles after its WLAST, with no stalls. Three rounds, one after another,
on queue 0, each beside a one-codeword job of the other kind on queue 1:

  * a decode job of 10 codewords of profile 0 (up to t errors each) whose second data burst is
    answered SLVERR;
  * a decode job of 10 codewords whose first status-record burst is answered SLVERR;
  * an encode job of 10 codewords whose second data burst is answered DECERR;

then a one-codeword decode job on queue 0. The failed job completes once, within the round's
cycle budget, with the write-error status naming the response and the channel (write flag 1,
counts zero), its output bytes each as before or the model's; no AR of its copy-0 stream comes
later than ERR_READ_ALLOWANCE cycles after the error's B handshake; its completion entry is
issued after the B response of every write burst of the job and the last R beat of every read
of it. Every other job is the model's to the byte, the whole memory is checked at the end, and
ERR_CAUSE.JOB with IRQ_STATUS.ERROR are set."""

import pyuvm
from cocotbext.axi.constants import AxiResp

from env.base_test import ErsBaseTest
from env.config import DECODE_UNITS, ENCODE_UNITS, require_units
from env.err_tools import (WC_DATA, WC_STATUS, check_completed, check_err_cause,
                           check_write_error_cut, write_areas)
from env.regmap import R
from env.stimulus import decode_job, encode_job
from model.top_model import PKGC, error_outcome

# (round, opcode of the failing job, channel, bursts of that channel passed before the error,
# response)
ROUNDS = (
    ("data burst 2 of a decode job", "dec", WC_DATA, 1, int(AxiResp.SLVERR)),
    ("record burst 1 of a decode job", "dec", WC_STATUS, 0, int(AxiResp.SLVERR)),
    ("data burst 2 of an encode job", "enc", WC_DATA, 1, int(AxiResp.DECERR)),
)
CODEWORDS = 10


@pyuvm.test()
class WriteErrorHangTest(ErsBaseTest):
    budget_cycles = 200_000
    # Core cycles a round may take from its submission to its last completion: a 10-codeword
    # job at 4 symbols a cycle moves its 2,550 bytes at 4 bytes a beat on R and on W in under
    # 4,000 cycles; a job that never completes fails the round here.
    round_budget = 20_000

    async def body(self):
        require_units(*DECODE_UNITS, *ENCODE_UNITS)
        env = self.env
        rng = env.rng
        drv = env.drv
        q1 = 1
        await self.bring_up(queues=(0, q1))
        env.mem.set_read_latency(2)
        env.mem.set_write_latency(2)
        t = env.profiles[0].t
        errs = []
        done = []
        for i, (name, op, chan, skip, resp) in enumerate(ROUNDS):
            tag = 0x100 + 0x10 * i
            if op == "dec":
                job = decode_job(env, 0, tag, 0, [rng.randint(0, t) for _ in range(CODEWORDS)])
                other = encode_job(env, q1, tag + 1, 0, 1)
            else:
                job = encode_job(env, 0, tag, 0, CODEWORDS)
                other = decode_job(env, q1, tag + 1, 0, [rng.randint(0, t)])
            lo, hi = next(a[1:] for a in write_areas(job) if a[0] == chan)
            env.mem.clear_errors()
            rule = env.mem.add_error("w", lo, hi, resp, ids=chan, skip=skip)
            job.outcomes = [error_outcome("w", chan, resp)]
            qm = drv.queues[0]
            cpl_addr = qm.cq_base + (qm.cq_head + len(qm.pending)) % qm.cq_size * \
                PKGC["CPL_BYTES"]
            env.watchdog.arm(self.round_budget, f"{self.get_type_name()}: round '{name}'")
            start = env.monitor.cycle
            await drv.submit(0, [job])
            await drv.submit(q1, [other])
            await drv.run_until_done()
            env.logger.info(f"round '{name}': {env.monitor.cycle - start} cycles")
            if rule.hits != 1:
                errs.append(f"round '{name}': error rule hit {rule.hits} times, once expected")
            errs += [f"round '{name}': {e}" for e in check_write_error_cut(env, job, cpl_addr)]
            done += [job, other]
        env.mem.clear_errors()
        env.watchdog.arm(self.round_budget, f"{self.get_type_name()}: the job after the rounds")
        last = decode_job(env, 0, 0x1F0, 0, [rng.randint(0, t)])
        await drv.submit(0, [last])
        await self.finish()
        check_completed(env, done + [last])
        if errs:
            raise AssertionError(f"{len(errs)} mismatches: " + "; ".join(errs))
        await check_err_cause(env, R["ERS_ERR_JOB"], "after write errors")
