"""The reference model against the independent implementations it is cross-checked with
(reedsolo and galois.ReedSolomon): field polynomials read from ers_pkg, encoding of every
shipped profile and of shortened, fcr != 0 and punctured codes, and decoding at 2v+e = n-k,
just past it, with erasure overflow and at random, every decision and output agreeing; symbol
and bitmap packing round trips; the queue ring arithmetic. Rebuild (Architecture, "Rebuild
path"): on every profile, e = n_list + p from p to n-k with no, one and several errors beside
the lost symbols: rebuilt codewords equal the transmitted one (reedsolo's erasure-only decoder
and galois agree, inside the model), unchecked exactly at e = n-k, the rest fall back to the
errors-and-erasures decision (corrected within 2v+e <= n-k); the specification's
reconstruction (constants c_j and X_j^-1, the high-order evaluator of the errata syndromes)
gives the same values and the same spare-syndrome test; D_j is zero exactly for a repeated
position; the list checks; the record flags, the descriptor's n_list field and the trace
word. When the unit benches' Reed-Solomon
model (dv/model/rs_model.py) exists, every decision is also compared with its decoder."""

import random

import cocotb

from model.dbg_model import decision_detail
from model.top_model import (GF, OP_REBUILD, PKGC, SHIPPED_PROFILES, UNC_ERASURE_OVF,
                             Descriptor, Profile, QueueModel, RsCode, StatusRecord,
                             list_dispatch_error, list_entry_errors, pack_bitmap,
                             pack_position_list, pack_symbols, unpack_bitmap, unpack_symbols)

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
    rebuild_checks(rng, profiles, dut._log)
    qm = QueueModel(0, 0x1000, 4, 0x2000, 4)
    assert qm.sq_free() == 3
    assert qm.sq_head_ok(type("J", (), {"sq_index": 0})(), 1) is True


def rebuild_trial(rng, code, n_list, v):
    """A rebuild codeword: n_list positions lost (random content), v errors elsewhere."""
    p = code.prof
    tx = code.transmitted(code.encode([rng.randrange(1 << p.m) for _ in range(p.k)]))
    listed = rng.sample(range(p.punct, p.n), n_list)
    rx = list(tx)
    lost = {p.n - 1 - i for i in listed}
    for s in lost:
        rx[s] = rng.randrange(1 << p.m)
    for s in rng.sample([s for s in range(p.stored) if s not in lost], v):
        rx[s] ^= rng.randrange(1, 1 << p.m)
    return tx, rx, listed, code.rebuild(rx, listed)


def spec_reconstruction(prof, rx, listed, p_lanes):
    """The specification's per-codeword reconstruction on the unit benches' model."""
    rp = rs_model.Profile(prof.m, prof.n, prof.k, prof.fcr, prof.punct)
    r = [0] * prof.n
    for s, x in enumerate(rx):
        r[prof.n - 1 - s] = x
    pos = sorted(listed) + list(range(prof.punct))
    consts = rs_model.rebuild_constants(rp, pos, p_lanes)
    for k in consts:
        top = prof.n + (-prof.n) % p_lanes - 1
        assert k.row * p_lanes + k.lane == top - k.pos, "row and lane of a position"
    ok, vals = rs_model.rebuild_values(rp, rs_model.syndromes(rp, r), consts)
    return ok, {i: r[i] ^ y for i, y in vals.items()}


def rebuild_checks(rng, profiles, log):
    assert rs_model is not None, "the rebuild cross-check needs dv/model/rs_model.py"
    for prof in profiles:
        code = RsCode(prof)
        room = prof.nk - prof.punct
        kinds = {}
        for n_list in sorted({0, 1, room // 2, room - 1, room, rng.randrange(room + 1)}):
            if n_list < 0:
                continue
            e = n_list + prof.punct
            for v in (0, 1, 2, (prof.nk - e) // 2, (prof.nk - e) // 2 + 1):
                if v < 0 or (e == prof.nk and v > 1):
                    continue
                tx, rx, listed, res = rebuild_trial(rng, code, n_list, v)
                assert res.n_era == e, f"{prof.name()}: rebuild counts {res.n_era} erasures"
                if v == 0 or e == prof.nk:
                    assert res.rebuilt and not res.fallback and res.ok and res.n_err == 0, \
                        f"{prof.name()}: e={e} v={v} not rebuilt"
                    assert res.unchecked == (e == prof.nk), f"{prof.name()}: unchecked flag"
                    if v == 0:
                        assert res.out == tx, f"{prof.name()}: e={e} rebuilt wrongly"
                else:
                    assert res.fallback and not res.rebuilt and not res.unchecked, \
                        f"{prof.name()}: e={e} v={v} with errors beyond the list rebuilt"
                    if 2 * v + e <= prof.nk:
                        assert res.ok and res.out == tx and res.n_err == v, \
                            f"{prof.name()}: e={e} v={v} fallback not corrected"
                for p_lanes in (16, 4):
                    ok, vals = spec_reconstruction(prof, rx, listed, p_lanes)
                    assert ok == res.rebuilt, f"{prof.name()}: spare-syndrome test differs"
                    if ok:
                        for i, x in vals.items():
                            if i >= prof.punct:
                                assert res.out[prof.n - 1 - i] == x, \
                                    f"{prof.name()}: reconstructed value at {i} differs"
                key = "rebuilt" if res.rebuilt else ("corrected" if res.ok else
                                                     f"unc{res.reason}")
                kinds[key] = kinds.get(key, 0) + 1
        log.info(f"{prof.name()}: rebuild decisions {kinds}")
        # A repeated position: D_j = 0 for both copies; the list checks.
        rp = rs_model.Profile(prof.m, prof.n, prof.k, prof.fcr, prof.punct)
        pos = rng.sample(range(prof.punct, prof.n), 3)
        consts = rs_model.rebuild_constants(rp, pos + [pos[1]], 16)
        assert [k.d == 0 for k in consts] == [False, True, False, True], "D_j of a repeat"
        assert all(k.d for k in rs_model.rebuild_constants(rp, pos, 16)), "D_j of a good list"
        assert not list_entry_errors(prof, pos)
        assert list_entry_errors(prof, pos + [pos[0]]), "repeat not found"
        assert list_entry_errors(prof, pos + [prof.n]), "n not out of range"
        assert list_entry_errors(prof, [0x0400 | pos[0]]), "bit 10 not out of range"
        assert list_entry_errors(prof, [0x8000 | pos[0]]), "bit 15 not out of range"
        if prof.punct:
            assert list_entry_errors(prof, [prof.punct - 1]), "punctured position listed"
        assert not list_dispatch_error(prof, room, 0x100)
        assert list_dispatch_error(prof, room + 1, 0x100), "too many entries"
        assert list_dispatch_error(prof, 1, 0x101), "odd list address"
    assert pack_position_list([1, 0x1234]) == bytes([1, 0, 0x34, 0x12])
    d = Descriptor(OP_REBUILD, 1, 3, 0x55, n_list=0x2A)
    v = int.from_bytes(d.pack(), "little")
    assert (v >> PKGC["DESC_NLIST_LSB"]) & 0x3F == 0x2A and v & 0xF == 4, "n_list field"
    rec = StatusRecord(7, 0, 16, 0, 0, rebuilt=1, unchecked=1)
    raw = int.from_bytes(rec.pack(), "little")
    assert (raw >> 36) & 7 == 0b101 and StatusRecord.unpack(rec.pack()) == rec, "record flags"
    assert (decision_detail(rec)[1] >> 4) & 7 == 0b101, "trace word 3 bits 6:4"
    assert (decision_detail(StatusRecord(1, 2, 3, 0, 0, fallback=1))[1] >> 4) & 7 == 0b010
