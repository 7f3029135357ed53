"""Job builders: random messages encoded by the model, errors injected at chosen or random
symbol positions, source data and descriptors placed in memory, and the model's expectation
of what the engine writes back (decode jobs: corrected codewords and status records; encode
jobs: the stored codewords, parity from the model checked against reedsolo and galois)."""

from model.top_model import (OP_DECODE, OP_ENCODE, Descriptor, RsCode, expect_decode_job,
                             expect_encode_job, pack_symbols, roundup16)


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
