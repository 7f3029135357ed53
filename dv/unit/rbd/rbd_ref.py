"""Reference of the rebuild-unit bench (ers_rbd), written from the specification ("Rebuild
path" of the architecture chapter, the headers of ers_kes_if, ers_errata_if, ers_dec_if,
ers_plist_if and ers_jobfail_if), never from the RTL.

For a random codeword of a profile (field, n, k, fcr, p), a job-wide position list and optional
errors outside the erased positions it gives:
  - what the erasure unit sends the rebuild unit (ers_kes_if): the syndromes
    S_j = r(alpha^(fcr+j)), j < n-k, of the received word r (punctured positions zero), the
    erasure locator Gamma(x) = prod (1 - X_j x) over the erased positions (the valid listed
    ones and the punctured p-1..0), and the errata syndromes Q_i = coefficient e+i of
    S(x) Gamma(x), i < n-k;
  - the expected outcome: rebuilt when the spare errata syndromes Q_0..Q_(n-k-e-1) are all zero
    (always when e = n-k), else fallback; a rebuilt codeword's values are the true errata of
    the codeword, received XOR transmitted at each erased position (or, when e = n-k and the
    word holds errors outside the erasures, received XOR the one codeword that agrees with the
    received word outside the erasures, by reedsolo's erasure decoding), placed at row
    (n+z-1-i) / P, lane (n+z-1-i) mod P, z = (-n) mod P;
  - the list's verdict: bad when an entry is out of range (i >= n, i < p, bits 15:10 set) or
    repeated.
Field arithmetic of the syndromes, Gamma and Q is galois (GF(2^8) and GF(2^10) with the
primitive polynomials read from ers_pkg.sv, alpha = 2), cross-checked against the model's
tables; codewords come from reedsolo through the model's codec. The specification's
reconstruction formula (c_j * omega(X_j^-1)) is checked against the true values as a model
self-check: a disagreement is a ModelError (the specification or the reference is wrong, not
the design).
"""

import re
from dataclasses import dataclass, field as dc_field
from functools import lru_cache

import numpy as np

from model.rs_model import (PKG_FILE, Codec, ModelError, _import_galois, erasure_locator,
                            pad_list, read_field_polys, syndromes)

LIST_W = 16
POS_MASK = 0x3FF  # bits 9:0 of an entry: the position; bits 15:10 must be zero
CPL_BAD_LIST = 9
UNC_NONE = 0

BAD_KINDS = ("range_high", "range_low", "high_bits", "repeat")


# ------------------------------------------------------------------ codeword context
def _pkg_ints(text):
    """localparam int NAME = value; lines of ers_pkg."""
    return {m.group(1): int(m.group(2))
            for m in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*(\d+)\s*;", text)}


@lru_cache(maxsize=None)
def ctx_layout():
    """Fields of cw_ctx_t as (name, lsb, width), read from the packed struct in ers_pkg.sv
    (first field in the most significant bits)."""
    text = PKG_FILE.read_text()
    consts = _pkg_ints(text)
    hit = re.search(r"typedef\s+struct\s+packed\s*\{([^{}]*)\}\s*cw_ctx_t\s*;", text)
    if not hit:
        raise ModelError("cw_ctx_t not found in ers_pkg.sv")
    fields = []
    for line in hit.group(1).splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        m = re.match(r"logic\s*(?:\[\s*(\w+)\s*-\s*1\s*:\s*0\s*\])?\s*(\w+)\s*;", line)
        if not m:
            raise ModelError(f"cw_ctx_t field not understood: {line}")
        width = consts[m.group(1)] if m.group(1) else 1
        fields.append((m.group(2), width))
    out, lsb = [], 0
    for name, width in reversed(fields):
        out.append((name, lsb, width))
        lsb += width
    return tuple(reversed(out))


def ctx_width():
    return sum(w for _, _, w in ctx_layout())


def pack_ctx(**vals):
    out = 0
    for name, lsb, width in ctx_layout():
        v = vals.get(name, 0)
        if v >> width:
            raise ValueError(f"ctx field {name} = {v} wider than {width} bits")
        out |= v << lsb
    return out


def unpack_ctx(value):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in ctx_layout()}


def ctx_text(value):
    c = unpack_ctx(value)
    return (f"slot {c['slot']} cw {c['cw_idx']} prof {c['prof']} rbd {c['rebuild']} "
            f"dis {c['discard']} buf {c['buf_slot']}")


# ------------------------------------------------------------------ galois arithmetic
@lru_cache(maxsize=None)
def gal_field(m):
    galois = _import_galois()
    return galois.GF(2**m, irreducible_poly=read_field_polys()[m])


def gal_poly(m, coeffs):
    """galois polynomial from coefficients lowest degree first."""
    galois = _import_galois()
    return galois.Poly(gal_field(m)(list(coeffs)), order="asc")


def gal_coeffs(poly, length):
    """Coefficients lowest degree first, padded or cut to length."""
    c = [int(x) for x in poly.coeffs[::-1]]
    return pad_list(c, length)


def gal_syndromes(prof, rx):
    """S_j = r(alpha^(fcr+j)), j < n-k, by galois."""
    gf = gal_field(prof.m)
    r = gal_poly(prof.m, rx)
    pts = gf(2) ** np.array([prof.fcr + j for j in range(prof.nk)], dtype=np.int64)
    return [int(x) for x in r(pts)]


def gal_gamma(prof, era):
    """prod (1 - X_j x), X_j = alpha^i, by galois (lowest degree first, degree e)."""
    gf = gal_field(prof.m)
    g = gal_poly(prof.m, [1])
    for i in sorted(era):
        g = g * gal_poly(prof.m, [1, int(gf(2) ** i)])
    return gal_coeffs(g, len(era) + 1)


def gal_errata_syndromes(prof, synd, gamma, e):
    """Q_i = coefficient e+i of S(x) Gamma(x), i < n-k."""
    prod = gal_poly(prof.m, synd) * gal_poly(prof.m, gamma)
    return gal_coeffs(prod, e + prof.nk)[e:e + prof.nk]


def spec_values(prof, era, tsyn):
    """The specification's reconstruction: omega(x) = sum_{m<e} Q_(n-k-e+m) x^m,
    c_j = X_j^(-(fcr+n-k)) / D_j, D_j = prod_{k != j} (1 + X_k X_j^-1), e_j = c_j omega(X_j^-1).
    Returns {position: value} or None when some D_j is zero."""
    gf = gal_field(prof.m)
    q = (1 << prof.m) - 1  # multiplicative group order (galois' order is the field size)
    e = len(era)
    nk = prof.nk
    omega = gal_poly(prof.m, [tsyn[nk - e + m] for m in range(e)] or [0])
    out = {}
    for i in era:
        xinv = gf(2) ** (-i % q)
        d = gf(1)
        for k in era:
            if k != i:
                d = d * (gf(1) + (gf(2) ** k) * xinv)
        if d == 0:
            return None
        c = (gf(2) ** ((-(prof.fcr + nk) * i) % q)) / d
        out[i] = int(c * omega(xinv))
    return out


# ------------------------------------------------------------------ position lists
def list_verdict(prof, entries):
    """(kind, erased) of a raw list: kind None for a valid list, else the first bad kind found
    (BAD_KINDS); erased = the positions the packer flags in every codeword: the punctured
    p-1..0 and the listed entries in range."""
    kind = None
    seen = set()
    for raw in entries:
        if raw >> 10:
            kind = kind or "high_bits"
        elif raw >= prof.n:
            kind = kind or "range_high"
        elif raw < prof.punct:
            kind = kind or "range_low"
        elif raw in seen:
            kind = kind or "repeat"
        seen.add(raw)
    erased = set(range(prof.punct))
    erased |= {raw for raw in entries if raw < (1 << 10) and prof.punct <= raw < prof.n}
    return kind, erased


def random_positions(prof, rng, count, regions=None):
    """count distinct listable positions (p..n-1). regions: list of 'message', 'parity',
    'edge' hints that are each given one position where possible (message: i >= n-k; parity:
    p <= i < n-k; edge: n-1 or p); the rest at random."""
    p, n, nk = prof.punct, prof.n, prof.nk
    pool = set(range(p, n))
    out = []
    for reg in regions or []:
        if len(out) >= count:
            break
        if reg == "message":
            cand = [i for i in range(nk, n) if i in pool]
        elif reg == "parity":
            cand = [i for i in range(p, nk) if i in pool]
        else:
            cand = [i for i in (n - 1, p) if i in pool]
        if cand:
            i = rng.choice(cand)
            out.append(i)
            pool.discard(i)
    out += rng.sample(sorted(pool), count - len(out))
    rng.shuffle(out)
    return out


def bad_list(prof, rng, kind, n_list):
    """A list of n_list entries (n_list + p <= n-k, at least 1; 2 for a repeat) with exactly
    one defect of the given kind at a random place."""
    good = random_positions(prof, rng, n_list)
    at = rng.randrange(n_list)
    if kind == "range_high":
        if prof.n > POS_MASK:
            raise ValueError("no position >= n in 10 bits")
        good[at] = rng.choice([prof.n, POS_MASK, rng.randrange(prof.n, POS_MASK + 1)])
    elif kind == "range_low":
        if prof.punct == 0:
            raise ValueError("no position < p")
        good[at] = rng.randrange(prof.punct)
    elif kind == "high_bits":
        good[at] = (rng.randrange(1, 64) << 10) | rng.randrange(prof.punct, prof.n)
    elif kind == "repeat":
        if n_list < 2:
            raise ValueError("a repeat needs two entries")
        other = rng.choice([j for j in range(n_list) if j != at])
        good[at] = good[other]
    else:
        raise ValueError(kind)
    return good


def split_list(entries, nl, rng, aligned=None):
    """ers_plist_if transfers of a list: [(pos list of nl, en mask, last)]. Entries in list
    order, lowest lane first; aligned lists start at lane 0, others at a random lane (an
    unaligned list address) with the first transfer partial. Lanes without an entry carry
    random values. An empty list is one transfer with en = 0 and last."""
    if aligned is None:
        aligned = rng.random() < 0.5
    lane = 0 if aligned else rng.randrange(nl)
    beats = []
    cur = [None] * nl
    for raw in entries:
        if lane == nl:
            beats.append(cur)
            cur = [None] * nl
            lane = 0
        cur[lane] = raw
        lane += 1
    if any(x is not None for x in cur) or not beats:
        beats.append(cur)
    out = []
    for b, lanes in enumerate(beats):
        pos = [x if x is not None else rng.getrandbits(LIST_W) for x in lanes]
        en = sum(1 << q for q, x in enumerate(lanes) if x is not None)
        out.append((pos, en, int(b == len(beats) - 1)))
    return out


# ------------------------------------------------------------------ codeword cases
@dataclass
class RbdCase:
    prof: object
    cw: list  # transmitted codeword by position
    rx: list  # received word by position (punctured positions zero)
    era: list  # erased positions (punctured and valid listed), sorted
    err: list  # error positions outside the erasures
    synd: list
    gamma: list  # degree e
    tsyn: list  # Q_0..Q_(n-k-1)
    rebuilt: bool
    values: dict = dc_field(default_factory=dict)  # position -> value (rebuilt only)

    @property
    def e(self):
        return len(self.era)

    @property
    def unchecked(self):
        return self.e == self.prof.nk


def make_case(prof, rng, era, n_err=0, keep_prob=0.25, msg=None):
    """Random codeword of prof with the erased positions era (punctured ones included: the
    packer's zero placeholders), the lost symbols replaced by random values (kept with
    probability keep_prob), and n_err errors at other positions."""
    gf_size = 1 << prof.m
    codec = Codec(prof)
    if msg is None:
        msg = [rng.randrange(gf_size) for _ in range(prof.k)]
    cw = codec.encode(msg)
    punct = set(range(prof.punct))
    era = sorted(set(era) | punct)
    rx = list(cw)
    for i in era:
        if i in punct:
            rx[i] = 0
        elif rng.random() >= keep_prob:
            rx[i] = rng.randrange(gf_size)
    free = [i for i in range(prof.n) if i not in set(era)]
    err = sorted(rng.sample(free, n_err))
    for i in err:
        rx[i] = cw[i] ^ rng.randrange(1, gf_size)
    return build_case(prof, cw, rx, era, err)


def build_case(prof, cw, rx, era, err):
    e = len(era)
    nk = prof.nk
    if e > nk:
        raise ValueError("more erasures than n-k")
    synd = gal_syndromes(prof, rx)
    if synd != syndromes(prof, rx):
        raise ModelError(f"{prof.name}: galois and model syndromes disagree")
    gamma = gal_gamma(prof, era)
    if gamma != pad_list(erasure_locator(prof, era), e + 1):
        raise ModelError(f"{prof.name}: galois and model erasure locators disagree")
    tsyn = gal_errata_syndromes(prof, synd, gamma, e)
    spare_zero = not any(tsyn[:nk - e])
    # The outcome from the codeword itself: no error outside the erasures must pass the spare
    # check; errors of weight at most n-k-e (below the distance of the code left by the
    # erasures) must fail it. Heavier error patterns are not generated.
    if not err and not spare_zero:
        raise ModelError(f"{prof.name}: clean word with nonzero spare errata syndromes")
    if err and e < nk and len(err) <= nk - e and spare_zero:
        raise ModelError(f"{prof.name}: {len(err)} errors with zero spare errata syndromes")
    if err and e < nk and len(err) > nk - e:
        raise ValueError("errors beyond the detection radius of the spare syndromes")
    case = RbdCase(prof=prof, cw=cw, rx=rx, era=list(era), err=list(err), synd=synd,
                   gamma=gamma, tsyn=tsyn, rebuilt=spare_zero)
    if case.rebuilt:
        if err:
            # e = n-k with errors: the engine cannot tell; it rebuilds into the one codeword
            # that agrees with the received word outside the erasures.
            target = Codec(prof).decode(rx, era)
            if target is None:
                raise ModelError(f"{prof.name}: erasure decoding of n-k erasures failed")
            if any(syndromes(prof, target)) or any(
                    target[i] != rx[i] for i in range(prof.n) if i not in set(era)):
                raise ModelError(f"{prof.name}: erasure decoding changed a kept symbol")
        else:
            target = cw
        case.values = {i: rx[i] ^ target[i] for i in era}
        spec = spec_values(prof, era, tsyn)
        if spec is None or spec != case.values:
            raise ModelError(f"{prof.name}: the specification's reconstruction formula "
                             f"disagrees with the true errata (e={e})")
    return case


def row_lane(prof, p_lanes, i):
    top = prof.n + prof.pad(p_lanes) - 1
    return (top - i) // p_lanes, (top - i) % p_lanes


def expected_rows(case, p_lanes):
    """Errata rows of a rebuilt codeword, ascending: [(row, [value or None per lane])]; None
    marks a punctured position (any value accepted). Lanes of other positions are zero. e = 0:
    one all-zero row 0."""
    prof = case.prof
    rows = {}
    for i in case.era:
        r, l = row_lane(prof, p_lanes, i)
        rows.setdefault(r, [0] * p_lanes)
        rows[r][l] = None if i < prof.punct else case.values[i]
    if not rows:
        rows[0] = [0] * p_lanes
    return sorted(rows.items())


def rows_sent_count(prof, p_lanes, era):
    rows = {row_lane(prof, p_lanes, i)[0] for i in era}
    return max(1, len(rows))
