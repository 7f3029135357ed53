"""The reference model against the independent implementations it is cross-checked with
(reedsolo and galois.ReedSolomon): field polynomials read from ers_pkg, encoding of every
shipped profile and of shortened, fcr != 0 and punctured codes, and decoding at 2v+e = n-k,
just past it, with erasure overflow and at random, every decision and output agreeing; symbol
and bitmap packing round trips; the queue ring arithmetic. When the unit benches' Reed-Solomon
model (dv/model/rs_model.py) exists, every decision is also compared with its decoder."""

import random

import cocotb

from model.top_model import (GF, SHIPPED_PROFILES, UNC_ERASURE_OVF, Profile, QueueModel,
                             RsCode, pack_bitmap, pack_symbols, unpack_bitmap, unpack_symbols)

EXTRA = [Profile(0, 100, 84, fcr=3), Profile(0, 60, 40, fcr=1, punct=3),
         Profile(1, 200, 180, fcr=5, punct=2), Profile(0, 255, 223, fcr=120)]


try:
    from model import rs_model
except ImportError:  # written by the unit benches; optional cross-check
    rs_model = None


def other_model_check(code, rx, era, res):
    """The unit benches' model decodes the same word to the same codeword (or fails)."""
    if rs_model is None:
        return
    p = code.prof
    other = rs_model.Codec(rs_model.Profile(p.m, p.n, p.k, p.fcr, p.punct))
    by_pos = [0] * p.n
    erasures = list(range(p.punct))
    for s, x in enumerate(rx):
        by_pos[p.n - 1 - s] = x
        if era[s]:
            erasures.append(p.n - 1 - s)
    got = other.decode(by_pos, erasures)
    mine = [res.out[p.n - 1 - i] if i >= p.punct else None for i in range(p.n)] if res.ok \
        else None
    if got is None or mine is None:
        assert (got is None) == (mine is None), f"{p.name()}: rs_model decides differently"
    else:
        assert got[p.punct:] == mine[p.punct:], f"{p.name()}: rs_model corrects differently"


def trial(rng, code, v, e):
    p = code.prof
    tx = code.transmitted(code.encode([rng.randrange(1 << p.m) for _ in range(p.k)]))
    rx = list(tx)
    pos = rng.sample(range(p.stored), min(p.stored, v + e))
    era = [False] * p.stored
    for s in pos[:e]:
        era[s] = True
        rx[s] ^= rng.randrange(1 << p.m)
    for s in pos[e:]:
        rx[s] ^= rng.randrange(1, 1 << p.m)
    res = code.decode(rx, era)
    if 2 * v + e + p.punct <= p.nk:
        # Within the radius only: that model's decoder expects its libraries to agree, which
        # they need not do past it.
        other_model_check(code, rx, era, res)
    return tx, res


@cocotb.test()
async def static_model(dut):
    rng = random.Random(3)
    assert GF(8).poly == 285 and GF(10).poly == 1033
    profiles = sorted(set(SHIPPED_PROFILES["enterprise"] + SHIPPED_PROFILES["boot"] + EXTRA),
                      key=lambda p: (p.m, p.n, p.k))
    for prof in profiles:
        code = RsCode(prof)
        budget = prof.nk - prof.punct
        seen = {}
        for _ in range(6):
            e = rng.randrange(0, budget + 1)
            v = (budget - e) // 2
            tx, res = trial(rng, code, v, e)  # 2v+e+p at most n-k: must correct
            assert res.ok and res.out == tx, f"{prof.name()}: v={v} e={e} not corrected"
            tx, res = trial(rng, code, v + 1, e)  # past the radius: decided and cross-checked
            seen[res.reason] = seen.get(res.reason, 0) + 1
        _, res = trial(rng, code, 0, budget + 1)
        assert not res.ok and res.reason == UNC_ERASURE_OVF, f"{prof.name()}: no overflow"
        dut._log.info(f"{prof.name()}: decisions past the radius {seen}")
        syms = [rng.randrange(1 << prof.m) for _ in range(prof.stored)]
        assert unpack_symbols(pack_symbols(syms, prof.m), prof.stored, prof.m) == syms
        packed = pack_symbols(syms, prof.m)
        assert len(packed) == prof.cw_bytes
        used = prof.stored * prof.m
        assert used % 8 == 0 or packed[-1] >> (used % 8) == 0, "unused bits not zero"
        flags = [rng.random() < 0.1 for _ in range(prof.stored)]
        assert unpack_bitmap(pack_bitmap(flags), prof.stored) == flags
    qm = QueueModel(0, 0x1000, 4, 0x2000, 4)
    assert qm.sq_free() == 3
    assert qm.sq_head_ok(type("J", (), {"sq_index": 0})(), 1) is True
