"""Job builders of the monitor tests: decode jobs with chosen errors and erasure-bitmap
erasures, combine-and-decode jobs with chosen disagreements between the copies, and encode
jobs; each returns the model's expectation of the job (destination bytes, records, per-codeword
decisions) as the scoreboard takes it, and the monitor model's feed (dv/model/dbg_model.py)
reads the same objects. The combiner's vote is the model's (the packer's chapter): with three
copies the majority where two agree, an erasure (copy 0's symbol) where no two agree; with two
copies every disagreement is an erasure; with the descriptor's strict flag every disagreement
is an erasure (the majority symbol kept); the bitmap's erasures are ORed in."""

from env.stimulus import corrupt, encode_job
from model.top_model import (OP_COMBINE, OP_DECODE, Descriptor, RsCode, expect_decode_job,
                             pack_bitmap, pack_symbols, roundup16, vote_copies)


def _place_decode(env, q, tag, prof_idx, count, srcs, bitmap_flags, opcode, copies=0):
    """Source copies, bitmap and destination in memory; the descriptor."""
    cwb = env.profiles[prof_idx].cw_bytes
    ext = env.addr_ext.get(q, 0) << 40
    addrs = []
    for i, data in enumerate(srcs):
        a = env.memmap.data(count * cwb, f"job 0x{tag:04x} src{i}")
        env.sb.host_write(a, data)
        addrs.append(a)
    bmp = 0
    if bitmap_flags is not None:
        raw = b"".join(pack_bitmap(f) for f in bitmap_flags)
        bmp = env.memmap.data(len(raw), f"job 0x{tag:04x} bitmap")
        env.sb.host_write(bmp, raw)
    dst = env.memmap.data(roundup16(count * cwb) + 8 * count, f"job 0x{tag:04x} dst+records")
    while len(addrs) < 3:
        addrs.append(0)
    desc = Descriptor(opcode, prof_idx, count, tag, src0=addrs[0] | ext,
                      src1=(addrs[1] | ext) if addrs[1] else 0,
                      src2=(addrs[2] | ext) if addrs[2] else 0,
                      bmp=(bmp | ext) if bmp else 0, dst=dst | ext, copies=copies,
                      bitmap=bitmap_flags is not None)
    return desc, addrs[0], dst


def codeword_plan(rng, prof, n_err, n_era):
    """Disjoint random positions (transmission indices) for n_err errors and n_era erasures."""
    pos = rng.sample(range(prof.stored), n_err + n_era)
    return sorted(pos[:n_err]), sorted(pos[n_err:])


def decode_era_job(env, q, tag, prof_idx, plan, bitmap=True):
    """A decode job; plan[c] = (error positions, erasure positions) of codeword c. Erased
    symbols get a random value (they may or may not differ from the transmitted one). With
    bitmap False the job carries no bitmap (plan erasures must be empty)."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    received, flags, tx_all = [], [], []
    for errs, eras in plan:
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        rx = corrupt(rng, tx, errs, prof.m)
        for s in eras:
            rx[s] = rng.randrange(1 << prof.m)
        received.append(rx)
        tx_all.append(tx)
        flags.append([s in eras for s in range(prof.stored)])
    count = len(plan)
    srcs = [b"".join(pack_symbols(rx, prof.m) for rx in received)]
    desc, src, dst = _place_decode(env, q, tag, prof_idx, count, srcs,
                                   flags if bitmap else None, OP_DECODE)
    job = expect_decode_job(q, tag, desc, prof, received, flags if bitmap else None)
    job.injected = [e for e, _ in plan]
    job.src, job.dst = src, dst
    job.received = received
    job.erasure_flags = flags
    job.transmitted = tx_all
    return job


def vote(copies, flags, strict=False):
    """The combiner's per-symbol vote (the model's, majority or strict), the bitmap's flags
    ORed in: (symbols, erasure flags)."""
    out, era = vote_copies(copies, strict=strict)
    return out, [e or f for e, f in zip(era, flags)]


def combine_job(env, q, tag, prof_idx, n_copies, plan, strict=False):
    """A combine-and-decode job; plan[c] = (positions corrupted in one copy only, positions
    where every copy differs (three copies: no majority, an erasure), errors common to every
    copy). No bitmap. strict: the descriptor's strict-vote flag (a symbol corrupted in one copy
    of three is then an erasure too)."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    per_copy = [[] for _ in range(n_copies)]
    voted, vflags = [], []
    for single, split, common in plan:
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        base = corrupt(rng, tx, common, prof.m)
        cps = [list(base) for _ in range(n_copies)]
        for s in single:
            cps[rng.randrange(n_copies)][s] ^= rng.randrange(1, 1 << prof.m)
        for s in split:
            vals = rng.sample(range(1, 1 << prof.m), n_copies)
            for i in range(n_copies):
                cps[i][s] = base[s] ^ vals[i]
        for i in range(n_copies):
            per_copy[i].append(cps[i])
        v, f = vote(cps, [False] * prof.stored, strict)
        voted.append(v)
        vflags.append(f)
    count = len(plan)
    srcs = [b"".join(pack_symbols(cw, prof.m) for cw in cp) for cp in per_copy]
    desc, src, dst = _place_decode(env, q, tag, prof_idx, count, srcs, None, OP_COMBINE,
                                   copies=n_copies)
    desc.strict = strict
    job = expect_decode_job(q, tag, desc, prof, voted, vflags)
    job.src, job.dst = src, dst
    job.received = voted
    job.erasure_flags = vflags
    return job


def enc_job(env, q, tag, prof_idx, count):
    return encode_job(env, q, tag, prof_idx, count)
