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


# ------------------------------------------------------------------------------------------
# errors and erasures, combine-and-decode
# ------------------------------------------------------------------------------------------
from model.top_model import (OP_COMBINE, Profile, expect_combine_job,  # noqa: E402
                             pack_bitmap)


def errata(rng, prof, v, e, erase_correct=0, keep=()):
    """A codeword's errata: v errors (value changed, not flagged) and e bitmap erasures
    (flagged; all but `erase_correct` of them also changed), at distinct random stored
    positions outside `keep`. Returns (changed positions, flagged positions)."""
    keep = set(keep)
    free = [s for s in range(prof.stored) if s not in keep]
    pos = rng.sample(free, v + e)
    flagged = sorted(pos[v:])
    changed = sorted(pos[:v] + flagged[erase_correct:])
    return changed, flagged


def decode_job_era(env, q, tag, prof_idx, cases, src_misalign=None, dst_misalign=None,
                   bmp_misalign=None, bitmap=True):
    """A decode job with an erasure bitmap: cases[c] = (changed, flagged) stored positions of
    codeword c; changed is a list (each symbol gets a random non-zero error value) or a dict
    {stored position: XOR value}."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    received, flags = [], []
    for changed, flagged in cases:
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        if isinstance(changed, dict):
            received.append([x ^ changed.get(s, 0) for s, x in enumerate(tx)])
        else:
            received.append(corrupt(rng, tx, changed, prof.m))
        fl = [False] * prof.stored
        for s in flagged:
            fl[s] = True
        flags.append(fl)
    count = len(cases)
    cwb = prof.cw_bytes
    src = env.memmap.data(count * cwb, f"job 0x{tag:04x} src", src_misalign)
    dst = env.memmap.data(roundup16(count * cwb) + 8 * count, f"job 0x{tag:04x} dst+records",
                          dst_misalign)
    env.sb.host_write(src, b"".join(pack_symbols(rx, prof.m) for rx in received))
    ext = env.addr_ext.get(q, 0) << 40
    desc = Descriptor(OP_DECODE, prof_idx, count, tag, src0=src | ext, dst=dst | ext)
    if bitmap:
        bmp = env.memmap.data(count * prof.bmp_bytes, f"job 0x{tag:04x} bitmap", bmp_misalign)
        env.sb.host_write(bmp, b"".join(pack_bitmap(fl) for fl in flags))
        desc.bitmap = True
        desc.bmp = bmp | ext
    job = expect_decode_job(q, tag, desc, prof, received, flags if bitmap else None)
    job.injected = [sorted(set(ch) | set(fl)) for ch, fl in cases]
    job.src, job.dst = src, dst
    return job


def combine_job(env, q, tag, prof_idx, copies, bitmaps=None, misalign=(None, None, None),
                dst_misalign=None, bmp_misalign=None, strict=False):
    """A combine-and-decode job: copies[c] = list of 2 or 3 dicts {stored position: XOR value}
    (each copy's changes from codeword c as transmitted; the same number of copies in every
    codeword); bitmaps[c] = flagged stored positions of codeword c, or bitmaps None (no
    bitmap). misalign: the byte offset of each copy's buffer (None: random). strict: the
    descriptor's strict-vote flag (the model votes accordingly)."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    n_copies = len(copies[0])
    if any(len(c) != n_copies for c in copies) or n_copies not in (2, 3):
        raise ValueError("2 or 3 copies in every codeword")
    count = len(copies)
    per_cw, flags = [], []
    for c in range(count):
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        cps = []
        for change in copies[c]:
            rx = list(tx)
            for s, x in change.items():
                rx[s] ^= x
            cps.append(rx)
        per_cw.append(cps)
        if bitmaps is not None:
            fl = [False] * prof.stored
            for s in bitmaps[c]:
                fl[s] = True
            flags.append(fl)
    cwb = prof.cw_bytes
    ext = env.addr_ext.get(q, 0) << 40
    srcs = []
    for i in range(n_copies):
        a = env.memmap.data(count * cwb, f"job 0x{tag:04x} copy {i}", misalign[i])
        env.sb.host_write(a, b"".join(pack_symbols(cps[i], prof.m) for cps in per_cw))
        srcs.append(a)
    dst = env.memmap.data(roundup16(count * cwb) + 8 * count, f"job 0x{tag:04x} dst+records",
                          dst_misalign)
    desc = Descriptor(OP_COMBINE, prof_idx, count, tag, src0=srcs[0] | ext,
                      src1=srcs[1] | ext, src2=(srcs[2] | ext) if n_copies == 3 else 0,
                      dst=dst | ext, copies=n_copies, strict=strict)
    if bitmaps is not None:
        bmp = env.memmap.data(count * prof.bmp_bytes, f"job 0x{tag:04x} bitmap", bmp_misalign)
        env.sb.host_write(bmp, b"".join(pack_bitmap(fl) for fl in flags))
        desc.bitmap = True
        desc.bmp = bmp | ext
    job = expect_combine_job(q, tag, desc, prof, per_cw, flags if bitmaps is not None else None)
    job.injected = [sorted({s for ch in cps for s in ch}) for cps in copies]
    job.src, job.srcs, job.dst = srcs[0], srcs, dst
    return job


def full_code_word(prof, support, rng):
    """A codeword of the full-length code of the profile (n = 2^m-1, the same n-k and first
    consecutive root) that is non-zero exactly at `support`, n-k+1 positions (degrees): one
    support position gets a random non-zero value and the other n-k are filled in by
    erasure-only decoding in the model (checked against reedsolo and galois). Returns {degree:
    value}."""
    full = Profile(prof.field, (1 << prof.m) - 1, (1 << prof.m) - 1 - prof.nk, prof.fcr)
    if len(set(support)) != prof.nk + 1:
        raise ValueError("support of n-k+1 positions")
    big_n = full.n
    first, rest = support[0], support[1:]
    word = [0] * big_n
    word[big_n - 1 - first] = rng.randrange(1, 1 << prof.m)
    flags = [False] * big_n
    for i in rest:
        flags[big_n - 1 - i] = True
    res = RsCode(full).decode(word, flags)
    if not res.ok:
        raise RuntimeError("erasure-only decoding of n-k erasures failed in the model")
    out = {big_n - 1 - s: x for s, x in enumerate(res.out) if x}
    if sorted(out) != sorted(support):
        raise RuntimeError("the full-length word is not of minimum weight")
    return out


def near_miss(prof, rng, region):
    """Received-word changes (a dict {stored position: XOR value} for decode_job_era) of a
    codeword c such that c is outside the decoding radius and a codeword w of the full-length
    code is within it, w differing from c at every punctured position and at one position of
    `region` ("shortened": a degree in [n, 2^m-1), so the locator has a root outside the
    shortened length and the codeword is uncorrectable; "punctured": only the punctured and
    stored positions, so the decoder corrects to w)."""
    p, nk, n = prof.punct, prof.nk, prof.n
    punct = list(range(p))
    if region == "shortened":
        extra = [rng.randrange(n, (1 << prof.m) - 1)]
    else:
        extra = []
    stored = rng.sample(range(p, n), nk + 1 - p - len(extra))
    w = full_code_word(prof, extra + punct + stored, rng)
    # Changes on a set A of the stored support: c is 2|A|+p > n-k away, w within the radius.
    a = (nk + 3 - p) // 2  # ceil((n-k-p+2)/2)
    return {n - 1 - i: w[i] for i in stored[:a]}


def three_copies(rng, prof, one_wrong, two_agree, all_differ, zero_right=0):
    """Changes of three copies: `one_wrong` positions wrong in one copy (outvoted),
    `two_agree` positions with the same wrong value in two copies, `all_differ` positions
    where no two copies agree (copy 0 right at the first `zero_right` of them)."""
    m = prof.m
    pos = rng.sample(range(prof.stored), one_wrong + two_agree + all_differ)
    cps = [{}, {}, {}]
    for s in pos[:one_wrong]:
        cps[rng.randrange(3)][s] = rng.randrange(1, 1 << m)
    for s in pos[one_wrong:one_wrong + two_agree]:
        x = rng.randrange(1, 1 << m)
        for c in rng.sample(range(3), 2):
            cps[c][s] = x
    for i, s in enumerate(pos[one_wrong + two_agree:]):
        vals = rng.sample(range(1, 1 << m), 3)
        if i < zero_right:
            vals[0] = 0
        for c in range(3):
            if vals[c]:
                cps[c][s] = vals[c]
    return cps


def two_copies(rng, prof, differ, both_wrong):
    """Changes of two copies: `differ` positions where they disagree (either one wrong, or
    both with different values), `both_wrong` positions with the same wrong value in both."""
    m = prof.m
    pos = rng.sample(range(prof.stored), differ + both_wrong)
    cps = [{}, {}]
    for s in pos[:differ]:
        kind = rng.randrange(3)
        x, y = rng.sample(range(1, 1 << m), 2)
        if kind != 1:
            cps[0][s] = x
        if kind != 0:
            cps[1][s] = y
    for s in pos[differ:]:
        x = rng.randrange(1, 1 << m)
        cps[0][s] = cps[1][s] = x
    return cps


# ------------------------------------------------------------------------------------------
# rebuild jobs (erasure position lists)
# ------------------------------------------------------------------------------------------
from model.top_model import OP_REBUILD, expect_rebuild_job, pack_position_list  # noqa: E402


def rebuild_positions(rng, prof, count, regions=("message", "parity")):
    """`count` distinct listable positions (p <= i <= n-1) drawn from the named regions:
    "message" (n-k..n-1) and "parity" (the transmitted parity, p..n-k-1); the punctured
    positions p-1..0 are added by the engine and never listed."""
    pool = []
    if "message" in regions:
        pool += range(prof.nk, prof.n)
    if "parity" in regions:
        pool += range(prof.punct, prof.nk)
    return rng.sample(pool, count)


def rebuild_job(env, q, tag, prof_idx, listed, extra, entries=None, list_misalign=None,
                src_misalign=None, dst_misalign=None):
    """A rebuild job of len(extra) codewords whose lost symbols are the positions `listed`:
    each codeword is encoded, the symbols at the listed positions are replaced by random
    values (what memory holds for a lost symbol; sometimes the right one), and extra[c] adds
    errors outside the listed positions: an int (that many at random stored positions) or a
    dict {stored position: XOR value}. `entries` is the list written to memory (default: the
    listed positions; a bad list for the invalid-list cases; n_list is its length);
    list_misalign the list buffer's byte offset (default a random even
    one; odd for the dispatch check). The expectation comes from expect_rebuild_job."""
    rng = env.rng
    prof = env.profiles[prof_idx]
    code = RsCode(prof)
    entries = list(listed) if entries is None else list(entries)
    n_list = len(entries)
    lost = {prof.n - 1 - i for i in listed}
    received, injected = [], []
    for spec in extra:
        msg = [rng.randrange(1 << prof.m) for _ in range(prof.k)]
        tx = code.transmitted(code.encode(msg))
        rx = list(tx)
        for s in lost:
            if rng.random() < 0.9:
                rx[s] = rng.randrange(1 << prof.m)
        if isinstance(spec, dict):
            changes = spec
        else:
            free = [s for s in range(prof.stored) if s not in lost]
            changes = {s: rng.randrange(1, 1 << prof.m) for s in rng.sample(free, spec)}
        for s, x in changes.items():
            rx[s] ^= x
        received.append(rx)
        injected.append(sorted(lost | set(changes)))
    count = len(extra)
    cwb = prof.cw_bytes
    ext = env.addr_ext.get(q, 0) << 40
    src = env.memmap.data(count * cwb, f"job 0x{tag:04x} src", src_misalign)
    env.sb.host_write(src, b"".join(pack_symbols(rx, prof.m) for rx in received))
    if list_misalign is None:
        list_misalign = 2 * rng.randrange(32)
    plist = env.memmap.data(max(2, 2 * len(entries)), f"job 0x{tag:04x} position list",
                            list_misalign)
    if entries:
        env.sb.host_write(plist, pack_position_list(entries))
    dst = env.memmap.data(roundup16(count * cwb) + 8 * count, f"job 0x{tag:04x} dst+records",
                          dst_misalign)
    desc = Descriptor(OP_REBUILD, prof_idx, count, tag, src0=src | ext, bmp=plist | ext,
                      dst=dst | ext, n_list=n_list)
    job = expect_rebuild_job(q, tag, desc, prof, received, entries)
    job.injected = injected
    job.src, job.dst = src, dst
    job.plist = plist
    job.listed = sorted(listed)
    return job


def describe_rebuild(job):
    """One log line of a rebuild job: its list and each codeword's decision."""
    path = {(True, False): "R", (False, True): "F"}
    dec = [f"{path.get((r.rebuilt, r.fallback), '?')}{'u' if r.unchecked else ''} "
           f"v{r.n_err} e{r.n_era}{'' if r.ok else ' unc%d' % r.reason}" for r in job.results]
    return (f"job 0x{job.tag:04x} {job.prof.name()}: {job.desc.count} codewords, list "
            f"{getattr(job, 'entries', [])}, status {job.status}, decisions {dec}")
