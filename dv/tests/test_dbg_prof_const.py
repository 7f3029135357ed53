"""Profile constants in the debug window (monitor chapter and register map, "Debug window"):
every constant of each shipped profile and of a committed random profile (random field, n, k,
first consecutive root and punctured count within the commit check's limits; enterprise in a
random profile from 2 on, boot rewritten into profile 1 and restored afterwards) reads the
value computed here with galois from the profile unit's definitions: n-k, the pad z = (-n) mod
P, beats, message beats, byte counts, the syndrome input scales and step, the top position,
the Chien start offsets for j <= 2*T_MAX, the Forney factors and step, and the generator
coefficients for j <= 2*T_MAX (from galois.ReedSolomon's generator polynomial, zero above
degree n-k). Offsets of a profile block past the listed entries, profiles from N_PROFILES on,
the window between the halt snapshot and the constants, and every write answer SLVERR."""

import pyuvm

from env.base_test import ErsBaseTest
from env.config import require_units
from env.dbg_access import fast_registers, normal_clocks
from env.reg_agent import OKAY, SLVERR
from env.reg_checks import Collect, RegCheckError, check_slverr
from env.regmap import R, pconst_addr
from model.top_model import Profile, RsCode, profile_commit_ok


def expected_constants(prof, p_lanes, t_max):
    """Name -> list of words, from the profile unit's constant table, computed with galois."""
    field, rs = RsCode(prof).galois()
    alpha = field(2)
    order = field.order - 1
    n, k, fcr, nk, punct, m = prof.n, prof.k, prof.fcr, prof.nk, prof.punct, prof.m
    z = (-n) % p_lanes
    top = n + z - 1
    c = fcr + nk

    def apow(e):
        return int(alpha ** (e % order))

    gen = [int(x) for x in rs.generator_poly.coeffs[::-1]]  # lowest degree first
    if len(gen) != nk + 1 or gen[nk] != 1:
        raise AssertionError(f"galois generator of {prof.name()} has degree {len(gen) - 1}")
    return {
        "NK": [nk],
        "PAD": [z],
        "BEATS": [(n + z) // p_lanes],
        "ENC_BEATS": [-(-k // p_lanes)],
        "CW_BYTES": [-(-(m * (n - punct)) // 8)],
        "MSG_BYTES": [-(-(m * k) // 8)],
        "BMP_BYTES": [-(-(n - punct) // 8)],
        "SYN_STEP": [apow(-fcr * p_lanes)],
        "POS_TOP": [apow(top)],
        "FORNEY_STEP": [apow(c * p_lanes)],
        "SYN_SCALE0": [apow(fcr * (top - lane)) for lane in range(p_lanes)],
        "FORNEY0": [apow(-c * (top - lane)) for lane in range(p_lanes)],
        "CHIEN_OFF": [apow(-j * top) for j in range(2 * t_max + 1)],
        "GEN": gen + [0] * (2 * t_max - nk),
    }


def random_profile(rng, t_max):
    while True:
        field = rng.randrange(2)
        n_max = (1 << (10 if field else 8)) - 1
        nk = rng.randint(2, 2 * t_max)
        n = rng.randint(nk + 1, n_max)
        prof = Profile(field, n, n - nk, fcr=rng.randrange(1024), punct=rng.randint(0, nk - 1))
        if profile_commit_ok(prof, t_max):
            return prof


@pyuvm.test()
class DbgProfConstTest(ErsBaseTest):
    budget_cycles = 600_000

    async def body(self):
        require_units("regs", "prof", "dbg")
        env = self.env
        regs = env.regs
        drv = env.drv
        p_lanes = env.params["P"]
        t_max = env.params["T_MAX"]
        npf = env.params["N_PROFILES"]
        await fast_registers(env)
        col = Collect(limit=30)
        checked = 0

        async def check_profile(idx, prof):
            nonlocal checked
            for name, words in expected_constants(prof, p_lanes, t_max).items():
                for j, want in enumerate(words):
                    addr = pconst_addr(idx, name, j)
                    got, resp = await regs.read(addr)
                    checked += 1
                    if resp != OKAY or got != want:
                        col.errs.append(f"profile {idx} {prof.name()} {name}[{j}] at "
                                        f"0x{addr:04x}: read 0x{got:x} ({resp}), expected "
                                        f"0x{want:x}")

        shipped = dict(env.profiles)
        for idx in sorted(shipped):
            await drv.wait_profile_valid(idx)
            await check_profile(idx, shipped[idx])
        slot = env.rng.randrange(2, npf) if npf > 2 else npf - 1
        prof = random_profile(env.rng, t_max)
        env.logger.info(f"random profile {prof.name()} committed into profile {slot}")
        if not await drv.set_profile(slot, prof):
            raise RegCheckError(f"{prof.name()} refused by the commit check")
        await check_profile(slot, prof)
        # Not listed: past the scalars, past lane P-1, past coefficient 2*T_MAX, past the last
        # profile, between the snapshot and the constants; writes anywhere in the block.
        base = pconst_addr(0, "NK")
        holes = [pconst_addr(0, "FORNEY_STEP") + 4, base + 0x0FC, base + 0x3FC,
                 pconst_addr(1, "CHIEN_OFF", 2 * t_max + 1), pconst_addr(1, "GEN", 2 * t_max + 1),
                 R["ERS_W_OMEGA"] + 0x100, R["ERS_W_PCONST"] - 4]
        if p_lanes < 32:
            holes += [pconst_addr(0, "SYN_SCALE0", p_lanes), pconst_addr(0, "FORNEY0", p_lanes)]
        if npf < 8:
            holes.append(pconst_addr(npf, "NK"))
        for addr in holes:
            await col.run(check_slverr(regs, addr, "unlisted profile-constant"))
        for addr in (pconst_addr(0, "NK"), pconst_addr(slot, "GEN", 0),
                     pconst_addr(slot, "SYN_SCALE0", p_lanes - 1)):
            before = await regs.rd(addr)
            resp = await regs.write(addr, 0xFFFFFFFF)
            if resp != SLVERR or await regs.rd(addr) != before:
                col.errs.append(f"write to profile constant 0x{addr:04x} answered {resp} or "
                                "changed it")
        if slot in shipped:
            await drv.set_profile(slot, shipped[slot])
            await check_profile(slot, shipped[slot])
        env.logger.info(f"{checked} profile-constant words read")
        col.done()
        await normal_clocks(env)
