"""Job builders: random messages encoded by the model, errors injected at chosen or random
symbol positions, source data and descriptors placed in memory, and the model's expectation
of what the engine writes back (decode jobs: corrected codewords and status records; encode
jobs: the stored codewords, parity from the model checked against reedsolo and galois)."""

from model.top_model import (OP_COMBINE, OP_DECODE, OP_ENCODE, Descriptor, RsCode,
                             expect_decode_job, expect_encode_job, pack_bitmap, pack_symbols,
                             roundup16)


def corrupt(rng, tx, positions, m):
    rx = list(tx)
    for s in positions:
        rx[s] ^= rng.randrange(1, 1 << m)
    return rx


def error_positions(rng, prof, spec):
    """spec: an int (that many errors at random positions) or an explicit list of positions."""
    if isinstance(spec, int):
        return sorted(rng.sample(range(prof.stored), spec))
    return sorted(spec)


def decode_job(env, q, tag, prof_idx, errors, src_misalign=None, dst_misalign=None):
    """A decode job of len(errors) codewords; errors[c] is the error spec of codeword c."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    count = len(errors)
    received, injected = [], []
    for c in range(count):
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        pos = error_positions(rng, prof, errors[c])
        received.append(corrupt(rng, tx, pos, prof.m))
        injected.append(pos)
    cwb = prof.cw_bytes
    src = env.memmap.data(count * cwb, f"job 0x{tag:04x} src", src_misalign)
    dst_len = roundup16(count * cwb) + 8 * count
    dst = env.memmap.data(dst_len, f"job 0x{tag:04x} dst+records", dst_misalign)
    env.sb.host_write(src, b"".join(pack_symbols(rx, prof.m) for rx in received))
    ext = env.addr_ext.get(q, 0) << 40
    desc = Descriptor(OP_DECODE, prof_idx, count, tag, src0=src | ext, dst=dst | ext)
    job = expect_decode_job(q, tag, desc, prof, received)
    job.injected = injected
    job.src = src
    job.dst = dst
    return job


def stream_job(env, q, tag, prof_idx, errors, copies=1, erasures=None, src_misalign=None,
               dst_misalign=None):
    """A decode job (copies 1) or a combine-and-decode job of 2 or 3 identical copies, with an
    erasure bitmap when `erasures` is given (erasures[c]: count or positions of codeword c's
    erased symbols). Identical copies agree on every symbol, so the combiner adds no erasure
    and the expectation is the decode of the received word with the bitmap's erasures. Every
    read stream of the job has its own buffer (job.src[0..copies-1], job.bmp)."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    count = len(errors)
    received, injected, flags = [], [], []
    for c in range(count):
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        pos = error_positions(rng, prof, errors[c])
        received.append(corrupt(rng, tx, pos, prof.m))
        injected.append(pos)
        era = error_positions(rng, prof, erasures[c]) if erasures else []
        flags.append([s in era for s in range(prof.stored)])
    cwb = prof.cw_bytes
    data = b"".join(pack_symbols(rx, prof.m) for rx in received)
    ext = env.addr_ext.get(q, 0) << 40
    srcs = []
    for i in range(copies):
        a = env.memmap.data(count * cwb, f"job 0x{tag:04x} copy {i}", src_misalign)
        env.sb.host_write(a, data)
        srcs.append(a)
    bmp = 0
    if erasures:
        bmp = env.memmap.data(count * prof.bmp_bytes, f"job 0x{tag:04x} bitmap", src_misalign)
        env.sb.host_write(bmp, b"".join(pack_bitmap(f) for f in flags))
    dst = env.memmap.data(roundup16(count * cwb) + 8 * count, f"job 0x{tag:04x} dst+records",
                          dst_misalign)
    pad = srcs + [0] * (3 - copies)
    desc = Descriptor(OP_DECODE if copies == 1 else OP_COMBINE, prof_idx, count, tag,
                      src0=pad[0] | ext, src1=(pad[1] | ext) if copies > 1 else 0,
                      src2=(pad[2] | ext) if copies > 2 else 0, bmp=(bmp | ext) if bmp else 0,
                      dst=dst | ext, copies=copies if copies > 1 else 0,
                      bitmap=bool(erasures))
    job = expect_decode_job(q, tag, desc, prof, received, flags if erasures else None)
    job.injected = injected
    job.src = srcs[0]
    job.srcs = srcs
    job.bmp = bmp
    job.dst = dst
    return job


def encode_job(env, q, tag, prof_idx, count, src_misalign=None, dst_misalign=None,
               messages=None):
    """An encode job of `count` codewords: random k-symbol messages (or the given ones) packed
    contiguously at the source; the destination receives count x cw_bytes."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    if messages is None:
        messages = [[rng.randrange(1 << prof.m) for _ in range(prof.k)] for _ in range(count)]
    if len(messages) != count:
        raise ValueError("one message per codeword")
    src = env.memmap.data(count * prof.msg_bytes, f"job 0x{tag:04x} enc src", src_misalign)
    dst = env.memmap.data(count * prof.cw_bytes, f"job 0x{tag:04x} enc dst", dst_misalign)
    env.sb.host_write(src, b"".join(pack_symbols(msg, prof.m) for msg in messages))
    ext = env.addr_ext.get(q, 0) << 40
    desc = Descriptor(OP_ENCODE, prof_idx, count, tag, src0=src | ext, dst=dst | ext)
    job = expect_encode_job(q, tag, desc, prof, messages)
    job.src = src
    job.dst = dst
    return job
