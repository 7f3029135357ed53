"""Reed-Solomon reference model of the Etna-RS engine.

Written from the specification (the codeword and framing conventions of the data-format chapter
and the interface definitions), never from the RTL. It provides:
  - the two fields, built from the primitive polynomials read out of ers_pkg.sv;
  - code profiles and their ers_prof_if constants, computed from the definitions in the
    ers_prof_if header;
  - systematic encoding and errors-and-erasures decoding through reedsolo and galois, each
    cross-checked against the other and against the model's own generator polynomial;
  - syndromes, erasure locator, modified syndromes, errata locator and the RiBM high-order
    evaluator from known errata positions, error values by the evaluator form of ers_loc_if,
    a Berlekamp-Massey solver with erasure seeding (informational), Chien root search;
  - the solver result of ers_loc_if (error locator sigma, erasure locator gamma, high-order
    errata evaluator omega of psi = sigma*gamma, one scale factor on sigma and omega) from
    known errata (solver_result) or by Berlekamp-Massey on the errata syndromes
    (solver_from_syndromes), and the Chien search's decision and errata rows on it
    (chien_decision); decode_through_model chains the two;
  - the decode framing of ers_sym_if and the packing of the interface structures.
Polynomials are lists of coefficients, lowest degree first. A codeword or received word is a
list indexed by position i (coefficient of x^i); position n-1 is sent first.
"""

import random
import re
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
PKG_FILE = ROOT / "rtl" / "common" / "ers_pkg.sv"
SYM_W = 10

# Field of a profile: the value of field_e in ers_pkg.
FIELD_CODE = {8: 0, 10: 1}

# unc_reason_e of ers_pkg.
UNC_NONE = 0
UNC_ERASURE_OVF = 1
UNC_DEGREE_FAIL = 2
UNC_ROOT_COUNT = 3
UNC_DISCARDED = 4

# prof_state_e of ers_pkg.
PS_INVALID = 0
PS_COMPUTING = 1
PS_VALID = 2

CNT_W = 6


def read_field_polys(path=PKG_FILE):
    """Primitive polynomials of GF(2^8) and GF(2^10) as written in ers_pkg.sv."""
    text = Path(path).read_text()
    polys = {}
    for m in (8, 10):
        hit = re.search(
            rf"localparam\s+logic\s*\[[^\]]*\]\s*GF{m}_POLY\s*=\s*\d+'d(\d+)\s*;", text)
        if not hit:
            raise RuntimeError(f"GF{m}_POLY not found in {path}")
        polys[m] = int(hit.group(1))
    return polys


class GF:
    """GF(2^m) with alpha = 2, log/antilog tables and polynomial helpers."""

    def __init__(self, m, poly):
        self.m = m
        self.poly = poly
        self.size = 1 << m
        self.order = self.size - 1
        self.exp = [0] * (2 * self.order)
        self.log = [-1] * self.size
        x = 1
        for i in range(self.order):
            if self.log[x] != -1:
                raise RuntimeError(f"polynomial {poly} is not primitive")
            self.exp[i] = x
            self.log[x] = i
            x <<= 1
            if x & self.size:
                x ^= poly
        if x != 1:
            raise RuntimeError(f"polynomial {poly} is not primitive")
        for i in range(self.order, 2 * self.order):
            self.exp[i] = self.exp[i - self.order]
        self.np_exp = np.array(self.exp + self.exp, dtype=np.int64)
        self.np_log = np.array(self.log, dtype=np.int64)

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[self.log[a] + self.log[b]]

    def mul_bitwise(self, a, b):
        """Carry-less product reduced by the field polynomial (independent of the tables)."""
        prod = 0
        for i in range(self.m):
            if (b >> i) & 1:
                prod ^= a << i
        for i in range(2 * self.m - 2, self.m - 1, -1):
            if (prod >> i) & 1:
                prod ^= self.poly << (i - self.m)
        return prod

    def inv(self, a):
        if a == 0:
            raise ZeroDivisionError("inverse of 0")
        return self.exp[(self.order - self.log[a]) % self.order]

    def div(self, a, b):
        return self.mul(a, self.inv(b))

    def apow(self, e):
        """alpha^e for any integer e."""
        return self.exp[e % self.order]

    def pow(self, a, e):
        if a == 0:
            return 0 if e != 0 else 1
        return self.exp[(self.log[a] * e) % self.order]

    def rand_nonzero(self, rng):
        return rng.randrange(1, self.size)

    # -------------------------------------------------------------- polynomials
    def poly_eval(self, p, x):
        acc = 0
        for coef in reversed(p):
            acc = self.mul(acc, x) ^ coef
        return acc

    def poly_mul(self, a, b):
        out = [0] * (len(a) + len(b) - 1)
        for i, ai in enumerate(a):
            if ai == 0:
                continue
            for j, bj in enumerate(b):
                if bj:
                    out[i + j] ^= self.mul(ai, bj)
        return out

    def poly_scale(self, p, c):
        return [self.mul(x, c) for x in p]

    def poly_from_roots_inv(self, positions):
        """prod (1 - alpha^i x) over the positions: the locator whose roots are alpha^-i."""
        p = [1]
        for i in positions:
            p = self.poly_mul(p, [1, self.apow(i)])
        return p


def poly_degree(p):
    for d in range(len(p) - 1, -1, -1):
        if p[d]:
            return d
    return -1


def pad_list(p, length):
    p = list(p[:length])
    return p + [0] * (length - len(p))


@lru_cache(maxsize=None)
def field(m):
    return GF(m, read_field_polys()[m])


# ------------------------------------------------------------------ profiles
@dataclass(frozen=True)
class Profile:
    """One row of the profile table: field (8 or 10), n, k, first consecutive root, punctured
    parity count."""

    m: int
    n: int
    k: int
    fcr: int = 0
    punct: int = 0

    @property
    def gf(self):
        return field(self.m)

    @property
    def nk(self):
        return self.n - self.k

    @property
    def name(self):
        text = f"RS({self.n},{self.k}) GF(2^{self.m})"
        if self.fcr:
            text += f" fcr {self.fcr}"
        if self.punct:
            text += f" p {self.punct}"
        return text

    def check(self, t_max):
        """The architecture's limits of a code: n <= 2^m-1, 2 <= n-k <= 2*T_MAX, p < n-k."""
        order = (1 << self.m) - 1
        if not (1 <= self.k < self.n <= order):
            raise ValueError(f"{self.name}: bad n, k")
        if not 2 <= self.nk <= 2 * t_max:
            raise ValueError(f"{self.name}: n-k outside 2..2*T_MAX")
        if not (0 <= self.punct < self.nk) or self.fcr >= 1024:
            raise ValueError(f"{self.name}: bad punct or fcr")

    def pad(self, p_lanes):
        return (-self.n) % p_lanes

    def beats(self, p_lanes):
        return (self.n + self.pad(p_lanes)) // p_lanes

    def top(self, p_lanes):
        """Highest framed position n+z-1 (lane 0 of beat 0)."""
        return self.n + self.pad(p_lanes) - 1

    def generator(self):
        """g(x) = prod_{j<n-k} (x - alpha^(fcr+j)), lowest degree first, g[n-k] = 1."""
        gf = self.gf
        g = [1]
        for j in range(self.nk):
            g = gf.poly_mul(g, [gf.apow(self.fcr + j), 1])
        return g

    def position(self, p_lanes, beat, lane):
        return self.top(p_lanes) - beat * p_lanes - lane


def prof_constants(prof, p_lanes, t_max):
    """The ers_prof_if entries of one valid profile, from the definitions in its header."""
    gf = prof.gf
    n, k, fcr, nk = prof.n, prof.k, prof.fcr, prof.nk
    z = prof.pad(p_lanes)
    top = n + z - 1
    m = prof.m
    gen = prof.generator()
    return {
        "state": PS_VALID,
        "cfg": (FIELD_CODE[m] << 36) | (n << 26) | (k << 16) | (fcr << 6) | prof.punct,
        "nk": nk,
        "pad": z,
        "beats": (n + z) // p_lanes,
        "enc_beats": -(-k // p_lanes),
        "cw_bytes": -(-((n - prof.punct) * m) // 8),
        "msg_bytes": -(-(k * m) // 8),
        "bmp_bytes": -(-(n - prof.punct) // 8),
        "syn_scale0": [gf.apow(fcr * (top - lane)) for lane in range(p_lanes)],
        "syn_step": gf.apow(-fcr * p_lanes),
        "pos_top": gf.apow(top),
        "chien_off": [gf.apow(-j * top) for j in range(2 * t_max + 1)],
        "forney0": [gf.apow(-(fcr + nk) * (top - lane)) for lane in range(p_lanes)],
        "forney_step": gf.apow((fcr + nk) * p_lanes),
        "gen": pad_list(gen, 2 * t_max + 1),
    }


# Flat port layout of a profile table: name -> (element width, elements per profile).
def prof_port_layout(p_lanes, t_max):
    return {
        "state": (2, 1),
        "cfg": (37, 1),
        "nk": (CNT_W, 1),
        "pad": (5, 1),
        "beats": (9, 1),
        "enc_beats": (9, 1),
        "cw_bytes": (11, 1),
        "msg_bytes": (11, 1),
        "bmp_bytes": (8, 1),
        "syn_scale0": (SYM_W, p_lanes),
        "syn_step": (SYM_W, 1),
        "pos_top": (SYM_W, 1),
        "chien_off": (SYM_W, 2 * t_max + 1),
        "forney0": (SYM_W, p_lanes),
        "forney_step": (SYM_W, 1),
        "gen": (SYM_W, 2 * t_max + 1),
    }


def pack_prof_table(profiles, p_lanes, t_max, n_profiles, invalid_fill=None):
    """Packed-array values of the whole table. profiles: list of Profile or None (invalid rows).
    Invalid rows are zero (or filled from invalid_fill, an rng, to show they are not used)."""
    layout = prof_port_layout(p_lanes, t_max)
    out = {name: 0 for name in layout}
    for idx in range(n_profiles):
        prof = profiles[idx] if idx < len(profiles) else None
        if prof is not None:
            prof.check(t_max)
            consts = prof_constants(prof, p_lanes, t_max)
        else:
            consts = {}
        for name, (width, count) in layout.items():
            if name in consts:
                val = consts[name]
            elif name == "state":
                val = PS_INVALID
            elif invalid_fill is not None:
                val = [invalid_fill.getrandbits(width) for _ in range(count)]
            else:
                val = 0
            vals = val if isinstance(val, list) else [val]
            if len(vals) == 1 and count > 1:
                vals = vals * count
            for e, v in enumerate(vals):
                out[name] |= (v & ((1 << width) - 1)) << ((idx * count + e) * width)
    return out


# ------------------------------------------------------------------ interface structures
def pack_ctx(slot, cw_idx, prof, discard, last_cw, rebuild=0, buf_slot=0):
    """cw_ctx_t: slot[26:25] cw_idx[24:9] prof[8:6] discard[5] last_cw[4] rebuild[3]
    buf_slot[2:0]."""
    return (slot << 25) | (cw_idx << 9) | (prof << 6) | (discard << 5) | (last_cw << 4) | \
        (rebuild << 3) | buf_slot


CTX_W = 27
CTX_DISCARD_BIT = 1 << 5  # cw_ctx_t discard
CTX_SLOT_LSB = 25  # cw_ctx_t slot


def pack_list(vals, width):
    out = 0
    for i, v in enumerate(vals):
        out |= (v & ((1 << width) - 1)) << (i * width)
    return out


def unpack_list(value, width, count):
    mask = (1 << width) - 1
    return [(value >> (i * width)) & mask for i in range(count)]


# ------------------------------------------------------------------ codec (reedsolo + galois)
class ModelError(RuntimeError):
    """The reference implementations disagree: the model, not the design, is wrong."""


@lru_cache(maxsize=None)
def _galois_code(m, nk, fcr):
    galois = _import_galois()
    gfm = _galois_field(m)
    order = (1 << m) - 1
    return galois.ReedSolomon(order, order - nk, field=gfm, alpha=gfm(2), c=fcr)


def _import_galois():
    """Import galois without the assertion-rewriting import hook that cocotb installs for test
    modules: numba cannot compile galois functions whose asserts were rewritten."""
    import sys
    if "galois" in sys.modules:
        return sys.modules["galois"]
    hooks = [h for h in sys.meta_path if type(h).__name__ == "AssertionRewritingHook"]
    for h in hooks:
        sys.meta_path.remove(h)
    try:
        import galois
    finally:
        for h in hooks:
            sys.meta_path.insert(0, h)
    return galois


@lru_cache(maxsize=None)
def _galois_field(m):
    galois = _import_galois()
    return galois.GF(2**m, irreducible_poly=field(m).poly)


@lru_cache(maxsize=None)
def _reedsolo_codec(m, nk, fcr):
    import reedsolo
    codec = reedsolo.RSCodec(nsym=nk, nsize=(1 << m) - 1, fcr=fcr, prim=field(m).poly, c_exp=m)
    _reedsolo_int_arrays()
    return codec


@lru_cache(maxsize=None)
def _int_bytearray():
    import reedsolo
    reedsolo.init_tables(prim=field(10).poly, c_exp=10)
    return reedsolo._bytearray


def _reedsolo_int_arrays():
    """reedsolo keeps one global array constructor, switched by the last table set-up; the
    integer-array one serves both fields, so it is put back before every call."""
    import reedsolo
    reedsolo._bytearray = _int_bytearray()


# Whether Codec also runs galois beside reedsolo. galois compiles its field and code
# functions on first use (about half a minute per field on the project's machines), so the
# unit benches turn it off (use_galois(False)) and take codewords from reedsolo with the
# model's own systematic and zero-syndrome checks; the model itself is cross-checked against
# galois and reedsolo by cross_check_libraries, in its own test.
_GALOIS = {"codec": True}


def use_galois(flag):
    _GALOIS["codec"] = bool(flag)


class Codec:
    """Encoder and decoder of one profile through reedsolo and galois, cross-checked (galois
    only while use_galois is on)."""

    def __init__(self, prof):
        self.prof = prof
        self.order = (1 << prof.m) - 1

    def _rs(self):
        return _reedsolo_codec(self.prof.m, self.prof.nk, self.prof.fcr)

    def _gal(self):
        return _galois_code(self.prof.m, self.prof.nk, self.prof.fcr)

    def encode(self, msg):
        """msg: k symbols, msg[0] the first (highest position). Returns codeword by position."""
        prof = self.prof
        n, k = prof.n, prof.k
        if len(msg) != k:
            raise ValueError("message length")
        full = [0] * (self.order - n) + list(msg)
        codec = self._rs()
        _reedsolo_int_arrays()
        rs_out = list(codec.encode(full))[-n:]
        if _GALOIS["codec"]:
            gfm = _galois_field(prof.m)
            gal_out = [int(x) for x in self._gal().encode(gfm(list(msg)))]
            if rs_out != gal_out:
                raise ModelError(f"{prof.name}: reedsolo and galois encoders disagree")
        cw = list(reversed(rs_out))  # cw[i] = coefficient of x^i
        # Own check: systematic form and zero syndromes.
        if cw[prof.nk:] != list(reversed(msg)):
            raise ModelError(f"{prof.name}: encoder output is not systematic")
        if any(syndromes(prof, cw)):
            raise ModelError(f"{prof.name}: encoder output has nonzero syndromes")
        return cw

    def decode(self, received, erasures):
        """Errors-and-erasures decode by both libraries. Returns the corrected codeword by
        position, or None when both report failure; raises ModelError when they disagree."""
        prof = self.prof
        n = prof.n
        trans = list(reversed(received))  # transmission order
        era_idx = sorted(n - 1 - i for i in erasures)
        import reedsolo
        try:
            full = [0] * (self.order - n) + trans
            codec = self._rs()
            _reedsolo_int_arrays()
            _, rs_cw, _ = codec.decode(full, erase_pos=[self.order - n + j for j in era_idx])
            rs_out = list(rs_cw)[-n:]
            if list(rs_cw)[: self.order - n] != [0] * (self.order - n):
                rs_out = None  # corrected into the shortened region: not a codeword of the code
        except reedsolo.ReedSolomonError:
            rs_out = None
        if not _GALOIS["codec"]:
            return None if rs_out is None else list(reversed(rs_out))
        gfm = _galois_field(prof.m)
        mask = np.zeros(n, dtype=bool)
        mask[era_idx] = True
        gal_cw, n_corr = self._gal().decode(gfm(trans), erasures=mask, output="codeword",
                                            errors=True)
        gal_out = None if int(n_corr) < 0 else [int(x) for x in gal_cw]
        if rs_out != gal_out:
            raise ModelError(f"{prof.name}: reedsolo and galois decoders disagree")
        return None if rs_out is None else list(reversed(rs_out))


# ------------------------------------------------------------------ decoder algebra
def syndromes(prof, r):
    """S_j = r(alpha^(fcr+j)), j < n-k; r by position."""
    gf = prof.gf
    arr = np.array(r, dtype=np.int64)
    nz = np.nonzero(arr)[0]
    if len(nz) == 0:
        return [0] * prof.nk
    logs = gf.np_log[arr[nz]]
    out = []
    for j in range(prof.nk):
        e = (logs + (prof.fcr + j) * nz) % gf.order
        out.append(int(np.bitwise_xor.reduce(gf.np_exp[e])))
    return out


def erasure_locator(prof, positions):
    """Gamma(x) = prod (1 - X_j x), X_j = alpha^i over the erasure positions; gamma[0] = 1."""
    return prof.gf.poly_from_roots_inv(sorted(positions))


def modified_syndromes(prof, synd, gamma):
    """T = S(x)*Gamma(x) mod x^(n-k)."""
    prod = prof.gf.poly_mul(list(synd), list(gamma))
    return pad_list(prod, prof.nk)


def series_div(prof, num, den, length):
    """num(x) / den(x) mod x^length as a power series (den[0] != 0)."""
    gf = prof.gf
    inv0 = gf.inv(den[0])
    rem = pad_list(num, length)
    out = []
    for j in range(length):
        q = gf.mul(rem[j], inv0)
        out.append(q)
        if q:
            for i in range(1, min(len(den), length - j)):
                rem[j + i] ^= gf.mul(q, den[i])
    return out


def case_from_modified(prof, tsyn, era):
    """A solver input given by its modified syndromes (not from a codeword) and erasure
    positions: the plain syndromes are S = T / Gamma mod x^(n-k). Not decodable by
    construction (no known transmitted word)."""
    gamma = erasure_locator(prof, era)
    synd = series_div(prof, tsyn, gamma, prof.nk)
    if modified_syndromes(prof, synd, gamma) != pad_list(tsyn, prof.nk):
        raise ModelError(f"{prof.name}: S = T / Gamma does not give T back")
    return DecodeCase(prof=prof, cw=None, rx=None, era=sorted(era), err=[], synd=synd,
                      gamma=gamma, tsyn=pad_list(tsyn, prof.nk), lam=None, omega=None,
                      decodable=False)


def high_order_evaluator(prof, lam, synd):
    """omega[j] = coefficient (n-k)+j of lambda(x)*S(x), j < n-k (RiBM high-order form)."""
    nk = prof.nk
    prod = prof.gf.poly_mul(list(lam), list(synd))
    return [prod[nk + j] if nk + j < len(prod) else 0 for j in range(nk)]


def classic_evaluator(prof, lam, synd):
    """omega_low = lambda(x)*S(x) mod x^(n-k)."""
    return pad_list(prof.gf.poly_mul(list(lam), list(synd)), prof.nk)


def odd_part(p):
    return [c if (j & 1) else 0 for j, c in enumerate(p)]


def error_value(prof, lam, omega, i):
    """Error value at position i by the ers_loc_if form:
    X^(-(fcr+n-k)) * omega(X^-1) / lambda_odd(X^-1), X = alpha^i."""
    gf = prof.gf
    xinv = gf.apow(-i)
    den = gf.poly_eval(odd_part(lam), xinv)
    if den == 0:
        return None
    num = gf.poly_eval(omega, xinv)
    return gf.mul(gf.apow(-(prof.fcr + prof.nk) * i), gf.div(num, den))


def error_value_classic(prof, lam, omega_low, i):
    """Forney's formula with the classic evaluator: X^(1-fcr) omega_low(X^-1) / lambda'(X^-1)."""
    gf = prof.gf
    xinv = gf.apow(-i)
    deriv = [lam[j] if (j & 1) else 0 for j in range(1, len(lam))]
    den = gf.poly_eval(deriv, xinv)
    if den == 0:
        return None
    return gf.mul(gf.apow((1 - prof.fcr) * i), gf.div(gf.poly_eval(omega_low, xinv), den))


def chien_roots(prof, lam, positions):
    """Positions i (from the given iterable) with lambda(alpha^-i) = 0."""
    gf = prof.gf
    return [i for i in positions if gf.poly_eval(lam, gf.apow(-i)) == 0]


def berlekamp_massey(prof, synd, gamma, n_era):
    """Berlekamp-Massey with erasure seeding (lambda = B = Gamma, L = e, steps e..n-k-1).
    Returns (lambda, L). Informational model of the solver for beyond-capacity cases."""
    gf = prof.gf
    nk = prof.nk
    lam = pad_list(gamma, nk + 1)
    bpoly = list(lam)
    big_l = n_era
    for r in range(n_era, nk):
        delta = 0
        for j in range(0, min(r, nk) + 1):
            delta ^= gf.mul(lam[j], synd[r - j])
        shifted = [0] + bpoly[:-1]
        if delta == 0:
            bpoly = shifted
            continue
        new = [a ^ gf.mul(delta, b) for a, b in zip(lam, shifted)]
        if 2 * big_l <= r + n_era:
            big_l = r + 1 - big_l + n_era
            inv = gf.inv(delta)
            bpoly = [gf.mul(c, inv) for c in lam]
        else:
            bpoly = shifted
        lam = new
    return lam, big_l


def poly_at_positions(prof, poly, positions):
    """poly(alpha^-i) for every position i given (numpy, vectorized)."""
    gf = prof.gf
    pos = np.asarray(list(positions), dtype=np.int64)
    acc = np.zeros(len(pos), dtype=np.int64)
    for j, c in enumerate(poly):
        if c:
            acc ^= gf.np_exp[(gf.log[c] - j * pos) % gf.order]
    return acc


def lambda_at_positions(prof, lam, positions):
    """lambda(alpha^-i) for every position i given (the errata locator's name for
    poly_at_positions)."""
    return poly_at_positions(prof, lam, positions)


def _np_mul(gf, a, b):
    """Element-wise product of two numpy arrays of field elements."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    out = np.zeros(len(a), dtype=np.int64)
    nz = (a != 0) & (b != 0)
    out[nz] = gf.np_exp[(gf.np_log[a[nz]] + gf.np_log[b[nz]]) % gf.order]
    return out


def errata_value(prof, sigma, gamma, omega, i):
    """Errata value at position i by the ers_loc_if form on the error locator sigma and the
    erasure locator gamma: X^(-(fcr+n-k)) * omega(X^-1) / psi_odd(X^-1), X = alpha^i,
    psi_odd = sigma_odd*gamma + sigma*gamma_odd. None where psi_odd(X^-1) = 0."""
    gf = prof.gf
    xinv = gf.apow(-i)
    den = gf.mul(gf.poly_eval(odd_part(sigma), xinv), gf.poly_eval(gamma, xinv)) ^ \
        gf.mul(gf.poly_eval(sigma, xinv), gf.poly_eval(odd_part(gamma), xinv))
    if den == 0:
        return None
    num = gf.poly_eval(omega, xinv)
    return gf.mul(gf.apow(-(prof.fcr + prof.nk) * i), gf.div(num, den))


@dataclass
class ChienResult:
    """Expected output of the Chien search and evaluator for one solver result."""

    ok: bool
    reason: int
    n_err: int  # sig_deg when ok, else 0
    n_era: int
    roots: list  # valid positions i with sigma(alpha^-i) = 0 and gamma(alpha^-i) != 0
    era_roots: list  # valid positions with gamma(alpha^-i) = 0 (empty on overflow)
    values: dict  # position -> errata value (ok only)
    rows: list  # per row, per lane: value to XOR (ok only; zero elsewhere)


def chien_decision(prof, p_lanes, sigma, gamma, omega, sig_deg, n_era, fail, overflow):
    """Decision and errata rows of ers_csee from its ers_loc_if input, by the specification.
    Position i, X = alpha^i, is an error where sigma(X^-1) = 0 and an erasure where
    gamma(X^-1) = 0. The roots of sigma that are not erasures are counted over the valid
    positions 0..n-1 only (pad lanes never, punctured positions yes); ok when no overflow, no
    degree failure and that count equals sig_deg; reason is the first cause (overflow, degree
    failure, root count); n_err = sig_deg when ok, else 0; n_era passes through. Values (ok
    only) by the ers_loc_if errata form at every error and erasure position, zero elsewhere
    and in the pad lanes. With overflow set gamma is not defined and is not looked at."""
    gf = prof.gf
    n = prof.n
    sig_v = poly_at_positions(prof, sigma, range(n))
    if overflow:
        gam_v = np.ones(n, dtype=np.int64)
    else:
        gam_v = poly_at_positions(prof, gamma, range(n))
    roots = [int(i) for i in np.nonzero((sig_v == 0) & (gam_v != 0))[0]]
    era_roots = [] if overflow else [int(i) for i in np.nonzero(gam_v == 0)[0]]
    ok = (not overflow) and (not fail) and len(roots) == sig_deg
    if overflow:
        reason = UNC_ERASURE_OVF
    elif fail:
        reason = UNC_DEGREE_FAIL
    elif not ok:
        reason = UNC_ROOT_COUNT
    else:
        reason = UNC_NONE
    values = {}
    if ok:
        for i in sorted(set(roots) | set(era_roots)):
            v = errata_value(prof, sigma, gamma, omega, i)
            if v is None:
                raise ModelError(f"{prof.name}: errata position {i} with psi_odd = 0 in a "
                                 f"decision that is ok")
            values[i] = v
    rows = []
    for b in range(prof.beats(p_lanes)):
        row = []
        for lane in range(p_lanes):
            i = prof.position(p_lanes, b, lane)
            row.append(values.get(i, 0) if i < n else 0)
        rows.append(row)
    return ChienResult(ok=ok, reason=reason, n_err=sig_deg if ok else 0, n_era=n_era,
                       roots=roots, era_roots=era_roots, values=values, rows=rows)


# ------------------------------------------------------------------ rebuild path
@dataclass
class RebuildConstant:
    """The reconstruction constants of one erased position i of a rebuild job (the
    architecture chapter, "Rebuild path"): X^-1 = alpha^-i, c = X^(-(fcr+n-k)) / D with
    D = prod over the job's other positions k of (1 + X_k X^-1), and the position's row
    (n+z-1-i) / P and lane (n+z-1-i) mod P in the codeword buffer."""

    pos: int
    xinv: int
    d: int
    c: int
    row: int
    lane: int


def rebuild_constants(prof, positions, p_lanes):
    """Constants of the job's erased positions (the listed ones and the punctured p-1..0), in
    the given order. D is zero exactly when a position is listed twice: c is then None."""
    gf = prof.gf
    top = prof.top(p_lanes)
    out = []
    for j, i in enumerate(positions):
        xinv = gf.apow(-i)
        d = 1
        for k, other in enumerate(positions):
            if k != j:
                d = gf.mul(d, 1 ^ gf.mul(gf.apow(other), xinv))
        c = gf.div(gf.apow(-(prof.fcr + prof.nk) * i), d) if d else None
        out.append(RebuildConstant(pos=i, xinv=xinv, d=d, c=c, row=(top - i) // p_lanes,
                                   lane=(top - i) % p_lanes))
    return out


def rebuild_q(prof, synd, positions):
    """Q_i = coefficient e+i of S(x) Gamma(x), i < n-k (Q_0..Q_(n-k-e-1) are the spare errata
    syndromes)."""
    e = len(positions)
    prod = pad_list(prof.gf.poly_mul(list(synd), erasure_locator(prof, positions)),
                    prof.nk + e)
    return prod[e:e + prof.nk]


def rebuild_values(prof, synd, consts):
    """The specification's reconstruction: omega(x) = sum_{m<e} Q_(n-k-e+m) x^m and, per
    position, e_j = c_j * omega(X_j^-1). Returns (spare syndromes zero, {position: value})."""
    gf = prof.gf
    positions = [k.pos for k in consts]
    e = len(positions)
    q = rebuild_q(prof, synd, positions)
    omega = q[prof.nk - e:prof.nk]
    vals = {k.pos: gf.mul(k.c, gf.poly_eval(omega, k.xinv)) for k in consts}
    return not any(q[:prof.nk - e]), vals


# ------------------------------------------------------------------ solver result model
@dataclass
class SolverResult:
    """Expected ers_loc_if payload of one codeword (without ctx): sigma and omega carry the
    common scale factor, gamma none. Lists at their natural length (callers pad them)."""

    sigma: list
    gamma: list
    omega: list  # n-k entries
    sig_deg: int
    n_era: int
    fail: int
    overflow: int
    big_l: int = 0  # Berlekamp-Massey length of sigma (solver_from_syndromes only)

    def scaled(self, gf, scale):
        """The same result with sigma and omega multiplied by another factor."""
        return SolverResult(sigma=gf.poly_scale(self.sigma, scale), gamma=list(self.gamma),
                            omega=gf.poly_scale(self.omega, scale), sig_deg=self.sig_deg,
                            n_era=self.n_era, fail=self.fail, overflow=self.overflow,
                            big_l=self.big_l)


def errata_evaluator(prof, sigma, gamma, synd):
    """omega[j] = coefficient (n-k)+j of psi(x)*S(x), psi = sigma*gamma, j < n-k."""
    return high_order_evaluator(prof, prof.gf.poly_mul(list(sigma), list(gamma)), synd)


def errata_syndromes(prof, synd, gamma, n_era):
    """The solver's input sequence: coefficients e .. n-k-1 of Gamma(x)*S(x) (n-k-e values)."""
    prod = pad_list(prof.gf.poly_mul(list(synd), list(gamma)), prof.nk)
    return prod[n_era:prof.nk]


def solver_result(prof, err, era, values, scale=1):
    """What the solver bank hands on for errors at the positions err and erasures at era
    (valid positions, disjoint; punctured positions among era), values: position -> errata
    value (received ^ transmitted; zero allowed at an erasure, not at an error). Decodable
    words (2v+e <= n-k): sigma = scale * prod over err (1 - X x), gamma = prod over era
    (1 - X x), omega = scale * the high-order errata evaluator of the syndromes of the errata
    pattern. e > n-k: overflow set, sigma = 1, omega = 0, gamma the erasure locator (the
    interface leaves it undefined). Beyond capacity otherwise (2v+e > n-k) a solver cannot
    give the true locator: use solver_from_syndromes."""
    gf = prof.gf
    err, era = sorted(set(err)), sorted(set(era))
    if set(err) & set(era):
        raise ValueError("error and erasure positions overlap")
    if any(not 0 <= i < prof.n for i in err + era):
        raise ValueError("errata position outside 0..n-1")
    if any(values.get(i, 0) == 0 for i in err):
        raise ValueError("an error needs a nonzero value")
    gamma = erasure_locator(prof, era)
    if len(era) > prof.nk:
        return SolverResult(sigma=[scale], gamma=gamma, omega=[0] * prof.nk, sig_deg=0,
                            n_era=len(era), fail=0, overflow=1)
    if 2 * len(err) + len(era) > prof.nk:
        raise ValueError("beyond capacity: the solver result is solver_from_syndromes'")
    pattern = [0] * prof.n
    for i in err + era:
        pattern[i] = values.get(i, 0)
    synd = syndromes(prof, pattern)
    sigma = gf.poly_from_roots_inv(err)
    omega = errata_evaluator(prof, sigma, gamma, synd)
    return SolverResult(sigma=gf.poly_scale(sigma, scale), gamma=gamma,
                        omega=gf.poly_scale(omega, scale), sig_deg=len(err), n_era=len(era),
                        fail=0, overflow=0, big_l=len(err))


def berlekamp_massey_plain(prof, seq):
    """Berlekamp-Massey on a sequence: the shortest C (C[0] = 1) with sum_l C[l] seq[r-l] = 0
    for r = L..len(seq)-1. Returns (C padded to len(seq)+1, L)."""
    gf = prof.gf
    nseq = len(seq)
    c = [1] + [0] * nseq
    bpoly = [1] + [0] * nseq
    big_l = 0
    shift = 1
    bdelta = 1
    for r in range(nseq):
        delta = seq[r]
        for j in range(1, big_l + 1):
            delta ^= gf.mul(c[j], seq[r - j])
        if delta == 0:
            shift += 1
            continue
        coef = gf.div(delta, bdelta)
        new = list(c)
        for j in range(nseq + 1 - shift):
            if bpoly[j]:
                new[j + shift] ^= gf.mul(coef, bpoly[j])
        if 2 * big_l <= r:
            bpoly = c
            big_l = r + 1 - big_l
            bdelta = delta
            shift = 1
        else:
            shift += 1
        c = new
    return c, big_l


def solver_from_syndromes(prof, synd, era, scale=1):
    """The solver's result by the specification's method, for any word (also beyond
    capacity): Berlekamp-Massey on the errata syndromes (coefficients e.. of Gamma(x)S(x))
    with the locator seeded with 1 gives sigma and its length L; fail when sigma's degree
    differs from L or 2L+e > n-k; omega is the high-order errata evaluator of sigma*Gamma.
    Erasure overflow (e > n-k): sigma = 1, omega = 0. Informational for beyond-capacity
    words (a solver of another schedule may reach a different wrong sigma; any sigma then
    fails the root count or miscorrects by the same rules)."""
    gf = prof.gf
    era = sorted(set(era))
    gamma = erasure_locator(prof, era)
    e = len(era)
    if e > prof.nk:
        return SolverResult(sigma=[scale], gamma=gamma, omega=[0] * prof.nk, sig_deg=0,
                            n_era=e, fail=0, overflow=1)
    sigma, big_l = berlekamp_massey_plain(prof, errata_syndromes(prof, synd, gamma, e))
    deg = poly_degree(sigma)
    sigma = sigma[:deg + 1]
    fail = int(deg != big_l or 2 * big_l + e > prof.nk)
    omega = errata_evaluator(prof, sigma, gamma, synd)
    return SolverResult(sigma=gf.poly_scale(sigma, scale), gamma=gamma,
                        omega=gf.poly_scale(omega, scale), sig_deg=deg, n_era=e, fail=fail,
                        overflow=0, big_l=big_l)


def decode_through_model(prof, p_lanes, rx, era, scale=1):
    """Full decode of a received word through the model's solver (solver_from_syndromes) and
    Chien search (chien_decision): the corrected word by position, or None when the decision
    is not ok."""
    res = solver_from_syndromes(prof, syndromes(prof, rx), era, scale)
    dec = chien_decision(prof, p_lanes, res.sigma, res.gamma, res.omega, res.sig_deg,
                         res.n_era, res.fail, res.overflow)
    if not dec.ok:
        return None
    out = list(rx)
    for i, v in dec.values.items():
        out[i] ^= v
    return out


def irreducible_quadratic(gf, rng):
    """A monic x^2 + a x + b with no root in the field (lowest degree first: [b, a, 1])."""
    logs = gf.np_log[np.arange(1, gf.size, dtype=np.int64)]
    while True:
        a, b = gf.rand_nonzero(rng), gf.rand_nonzero(rng)
        # value at every nonzero x (at x = 0 it is b, nonzero)
        vals = gf.np_exp[(2 * logs) % gf.order] ^ gf.np_exp[(gf.log[a] + logs) % gf.order] ^ b
        if not np.any(vals == 0):
            return [b, a, 1]


# ------------------------------------------------------------------ decode cases
@dataclass
class DecodeCase:
    """One received codeword with its known errata and every expected intermediate value."""

    prof: Profile
    cw: list  # transmitted codeword by position
    rx: list  # received word by position (punctured positions 0)
    era: list  # erasure positions (punctured ones included)
    err: list  # error positions (not erased, received != transmitted)
    synd: list  # S_0..S_(n-k-1)
    gamma: list  # erasure locator, degree e
    tsyn: list  # modified syndromes, n-k entries
    lam: list  # errata locator from the known positions (constant term 1)
    omega: list  # high-order evaluator of lam, n-k entries
    decodable: bool  # 2v + e <= n-k

    @property
    def n_era(self):
        return len(self.era)

    @property
    def n_err(self):
        return len(self.err)

    def errata_values(self):
        """Value to XOR into each position: received ^ transmitted (zero where equal)."""
        return {i: self.rx[i] ^ self.cw[i] for i in set(self.era) | set(self.err)}

    @property
    def sigma(self):
        """Error locator prod over the error positions (1 - X x) (known words only)."""
        return self.prof.gf.poly_from_roots_inv(sorted(self.err))

    def loc_result(self, scale=1):
        """The solver bank's result for this word (SolverResult): from the known errata of a
        decodable word (solver_result), else by the solver's method on the syndromes
        (solver_from_syndromes, also for erasure overflow)."""
        if self.decodable:
            return solver_result(self.prof, self.err, self.era, self.errata_values(), scale)
        return solver_from_syndromes(self.prof, self.synd, self.era, scale)


def make_case(prof, rng, n_err, n_era_extra=0, era_pos=None, err_pos=None, check_decode=True,
              erased_keep_prob=0.25):
    """Random codeword of the profile with n_err errors and erasures at the punctured positions
    plus n_era_extra random ones (or the given era_pos). err_pos fixes the error positions."""
    gf = prof.gf
    codec = Codec(prof)
    msg = [rng.randrange(gf.size) for _ in range(prof.k)]
    cw = codec.encode(msg)
    punct = set(range(prof.punct))
    if era_pos is None:
        others = [i for i in range(prof.n) if i not in punct]
        era = punct | set(rng.sample(others, n_era_extra))
    else:
        era = punct | set(era_pos)
    if err_pos is None:
        free = [i for i in range(prof.n) if i not in era]
        err = set(rng.sample(free, n_err))
    else:
        err = set(err_pos)
        if err & era:
            raise ValueError("error and erasure positions overlap")
    rx = list(cw)
    for i in era:
        if i in punct:
            rx[i] = 0
        elif rng.random() >= erased_keep_prob:
            rx[i] = rng.randrange(gf.size)
    for i in err:
        rx[i] = cw[i] ^ gf.rand_nonzero(rng)
    return build_case(prof, cw, rx, sorted(era), sorted(err), check_decode)


def build_case(prof, cw, rx, era, err, check_decode=True, known=True):
    """Expected values of a received word. known: cw is the transmitted codeword and err lists
    every position where rx differs from it outside the erasures. The errata locator and
    evaluator from the known positions are only formed for known decodable cases (None
    otherwise); gamma and the modified syndromes only when e <= n-k (None on overflow)."""
    synd = syndromes(prof, rx)
    decodable = known and 2 * len(err) + len(era) <= prof.nk
    gamma = erasure_locator(prof, era) if len(era) <= prof.nk else None
    lam = prof.gf.poly_from_roots_inv(sorted(set(era) | set(err))) if decodable else None
    case = DecodeCase(
        prof=prof, cw=cw, rx=rx, era=list(era), err=list(err), synd=synd, gamma=gamma,
        tsyn=modified_syndromes(prof, synd, gamma) if gamma is not None else None, lam=lam,
        omega=high_order_evaluator(prof, lam, synd) if decodable else None,
        decodable=decodable)
    if case.decodable:
        self_check_case(case, check_decode)
    return case


def self_check_case(case, check_decode=True):
    """Every identity the decoder relies on, for a decodable case."""
    prof = case.prof
    vals = case.errata_values()
    omega_low = classic_evaluator(prof, case.lam, case.synd)
    for i, v in vals.items():
        if error_value(prof, case.lam, case.omega, i) != v:
            raise ModelError(f"{prof.name}: high-order evaluator gives a wrong value at {i}")
        if error_value_classic(prof, case.lam, omega_low, i) != v:
            raise ModelError(f"{prof.name}: Forney's formula gives a wrong value at {i}")
    lam_bm, big_l = berlekamp_massey(prof, case.synd, case.gamma, case.n_era)
    if lam_bm[0] == 0 or big_l != len(vals):
        raise ModelError(f"{prof.name}: Berlekamp-Massey length differs from the errata count")
    norm = prof.gf.inv(lam_bm[0])
    if pad_list([prof.gf.mul(c, norm) for c in lam_bm], prof.nk + 1) != \
            pad_list(case.lam, prof.nk + 1):
        raise ModelError(f"{prof.name}: Berlekamp-Massey locator differs from the errata locator")
    # The result of the sigma/gamma interface: psi = sigma*gamma is the errata locator, omega
    # the same evaluator, the errata form gives every value, and the solver's method on the
    # errata syndromes reaches the same sigma.
    gf = prof.gf
    res = case.loc_result()
    if pad_list(gf.poly_mul(res.sigma, res.gamma), prof.nk + 1) != pad_list(case.lam, prof.nk + 1) \
            or res.omega != case.omega:
        raise ModelError(f"{prof.name}: sigma*gamma or omega differs from the errata locator's")
    for i, v in vals.items():
        if errata_value(prof, res.sigma, res.gamma, res.omega, i) != v:
            raise ModelError(f"{prof.name}: sigma/gamma errata form gives a wrong value at {i}")
    bm = solver_from_syndromes(prof, case.synd, case.era)
    if bm.fail or bm.sig_deg != case.n_err or bm.big_l != case.n_err or \
            gf.poly_scale(bm.sigma, gf.inv(bm.sigma[0])) != res.sigma:
        raise ModelError(f"{prof.name}: Berlekamp-Massey on the errata syndromes does not give "
                         f"the error locator")
    if check_decode:
        out = Codec(prof).decode(case.rx, case.era)
        if out != case.cw:
            raise ModelError(f"{prof.name}: library decoders do not return the codeword")


# ------------------------------------------------------------------ decode framing
def frame(prof, p_lanes, rx, era):
    """Beats of the decode stream (ers_sym_if): list of dicts with sym, era, vld (lists of P),
    sof, eof. Lane l of beat b holds position n+z-1-b*P-l; front pad lanes are not valid."""
    era_set = set(era)
    beats = []
    nbeats = prof.beats(p_lanes)
    for b in range(nbeats):
        sym, er, vld = [], [], []
        for lane in range(p_lanes):
            i = prof.position(p_lanes, b, lane)
            if i >= prof.n:
                sym.append(0)
                er.append(0)
                vld.append(0)
            else:
                sym.append(rx[i])
                er.append(1 if i in era_set else 0)
                vld.append(1)
        beats.append({"sym": sym, "era": er, "vld": vld, "sof": int(b == 0),
                      "eof": int(b == nbeats - 1)})
    return beats


# ------------------------------------------------------------------ profile sets
def profile_sets(name):
    """Fixed profile tables used by the unit benches (see dv/tests/cases/unit_profiles.json)."""
    import json
    data = json.loads((ROOT / "dv" / "tests" / "cases" / "unit_profiles.json").read_text())
    return {key: [Profile(**row) if row else None for row in rows]
            for key, rows in data[name].items()}


# ------------------------------------------------------------------ library cross-check
def cross_check_libraries(prof, rng, trials=8, p_lanes=(16, 4), t_max=16):
    """The model against galois (and, through Codec with galois on, reedsolo) for one profile:
    field products, generator, encoding and decoding, and for random decodable words the
    syndromes, erasure locator, modified syndromes, errata locator roots, high-order evaluator
    and Forney values computed with galois polynomials; the ers_prof_if constants as galois
    powers of alpha. Raises ModelError on the first difference; returns the words checked."""
    galois = _import_galois()
    use_galois(True)
    gf = prof.gf
    fld = _galois_field(prof.m)
    alpha = fld(2)
    if int(fld.primitive_element) != 2:
        raise ModelError(f"{prof.name}: alpha = 2 is not galois' primitive element")

    def fail(what):
        raise ModelError(f"{prof.name}: {what} differs from galois")

    def apow(e):
        return alpha ** (e % gf.order)

    for _ in range(200):
        a, b = rng.randrange(gf.size), rng.randrange(gf.size)
        if gf.mul(a, b) != int(fld(a) * fld(b)):
            fail(f"product {a:#x} * {b:#x}")
    gen = galois.Poly.Roots([apow(prof.fcr + j) for j in range(prof.nk)], field=fld)
    if [int(c) for c in gen.coeffs[::-1]] != prof.generator():
        fail("generator polynomial")
    mod = galois.Poly.Degrees([prof.nk], field=fld)
    for trial in range(trials):
        e = rng.randrange(prof.punct, prof.nk + 1)
        v = (prof.nk - e) // 2 if trial == 0 else rng.randrange(0, (prof.nk - e) // 2 + 1)
        case = make_case(prof, rng, v, e - prof.punct, check_decode=True)
        rx = galois.Poly(fld(case.rx[::-1]))
        if [int(rx(apow(prof.fcr + j))) for j in range(prof.nk)] != case.synd:
            fail("syndromes")
        gamma = galois.Poly([1], field=fld)
        for i in case.era:
            gamma = gamma * galois.Poly([apow(i), 1], field=fld)
        if [int(c) for c in gamma.coeffs[::-1]] != case.gamma:
            fail("erasure locator")
        synd = galois.Poly(fld(case.synd[::-1]))
        tsyn = [int(c) for c in ((synd * gamma) % mod).coeffs[::-1]] + [0] * prof.nk
        if tsyn[:prof.nk] != case.tsyn:
            fail("modified syndromes")
        lam = galois.Poly(fld(case.lam[::-1]))
        errata = set(case.era) | set(case.err)
        if sorted(int(x) for x in lam.roots()) != sorted(int(apow(-i)) for i in errata):
            fail("errata locator roots")
        prod = (lam * synd).coeffs[::-1]
        omega = [int(prod[prof.nk + j]) if prof.nk + j < len(prod) else 0
                 for j in range(prof.nk)]
        if omega != case.omega:
            fail("high-order evaluator")
        omega_low = (lam * synd) % mod
        deriv = lam.derivative()
        for i in errata:
            x = apow(i)
            value = x ** ((1 - prof.fcr) % gf.order) * omega_low(x ** -1) / deriv(x ** -1)
            if int(value) != case.rx[i] ^ case.cw[i]:
                fail(f"Forney value at position {i}")
        # The sigma/gamma solver result against galois: sigma's roots are the errors, gamma's
        # the erasures, omega the high part of sigma*gamma*S; the Chien model corrects the word.
        scale = gf.rand_nonzero(rng)
        loc = case.loc_result(scale)
        sig = galois.Poly(fld(loc.sigma[::-1]))
        if sorted(int(x) for x in sig.roots()) != sorted(int(apow(-i)) for i in case.err) or \
                sig.degree != case.n_err or int(sig.coeffs[-1]) != scale:
            fail("error locator sigma")
        if loc.gamma != case.gamma:
            fail("erasure locator passed on")
        prod = (sig * gamma * synd).coeffs[::-1]
        want = [int(prod[prof.nk + j]) if prof.nk + j < len(prod) else 0
                for j in range(prof.nk)]
        if loc.omega != want:
            fail("errata evaluator of sigma*gamma")
        res = chien_decision(prof, p_lanes[0], loc.sigma, loc.gamma, loc.omega, loc.sig_deg,
                             loc.n_era, 0, 0)
        if not res.ok or res.values != case.errata_values() or res.n_err != case.n_err or \
                sorted(res.roots) != case.err or sorted(res.era_roots) != sorted(case.era):
            raise ModelError(f"{prof.name}: chien_decision does not correct a decodable word")
        if decode_through_model(prof, p_lanes[0], case.rx, case.era, scale) != case.cw:
            raise ModelError(f"{prof.name}: the model's solver and Chien search do not decode "
                             f"a decodable word")
    # Past the radius and with erasure overflow: what the model's solver and Chien search
    # correct, reedsolo corrects the same way (miscorrection into a codeword within the
    # radius); what the model fails, reedsolo fails or puts farther than the radius.
    for trial in range(trials):
        e = rng.randrange(prof.punct, prof.nk + 2)
        v = max(0, (prof.nk - e) // 2 + 1 + rng.randrange(0, 3))
        v = min(v, prof.n - e)
        case = make_case(prof, rng, v, e - prof.punct, check_decode=False)
        with_galois = _GALOIS["codec"]
        use_galois(False)  # past the radius the two libraries need not agree with each other
        try:
            want = Codec(prof).decode(case.rx, case.era)
        finally:
            use_galois(with_galois)
        got = decode_through_model(prof, p_lanes[0], case.rx, case.era,
                                   gf.rand_nonzero(rng))
        if got is None and want is not None:
            # reedsolo also accepts a codeword farther than the radius (2v'+e > n-k, v' its
            # changes outside the erasures); the specification fails those (2L+e > n-k).
            changed = sum(1 for i in range(prof.n) if want[i] != case.rx[i] and
                          i not in set(case.era))
            if 2 * changed + e <= prof.nk:
                raise ModelError(f"{prof.name}: the model fails a word reedsolo corrects "
                                 f"within the radius (v {v}, e {e})")
        elif got != want:
            raise ModelError(f"{prof.name}: model decode and library decode differ past the "
                             f"radius (v {v}, e {e})")
    for lanes in p_lanes:
        consts = prof_constants(prof, lanes, t_max)
        top = prof.top(lanes)
        want = {
            "syn_scale0": [int(apow(prof.fcr * (top - lane))) for lane in range(lanes)],
            "syn_step": int(apow(-prof.fcr * lanes)),
            "pos_top": int(apow(top)),
            "chien_off": [int(apow(-j * top)) for j in range(2 * t_max + 1)],
            "forney0": [int(apow(-(prof.fcr + prof.nk) * (top - lane))) for lane in range(lanes)],
            "forney_step": int(apow((prof.fcr + prof.nk) * lanes)),
        }
        for name, val in want.items():
            if consts[name] != val:
                fail(f"profile constant {name} at P = {lanes}")
    return trials


# ------------------------------------------------------------------ self test
def _self_test():
    rng = random.Random(7)
    for m in (8, 10):
        gf = field(m)
        for _ in range(2000):
            a, b = rng.randrange(gf.size), rng.randrange(gf.size)
            assert gf.mul(a, b) == gf.mul_bitwise(a, b)
    profs = [Profile(8, 255, 239), Profile(10, 528, 514), Profile(8, 100, 80, 1),
             Profile(8, 63, 50), Profile(8, 255, 223, 120), Profile(10, 160, 130, 5, 3),
             Profile(8, 255, 239, 3, 2)]
    for prof in profs:
        t_eff = prof.nk
        for trial in range(6):
            e = rng.randrange(prof.punct, t_eff + 1)
            v = (prof.nk - e) // 2
            case = make_case(prof, rng, v, e - prof.punct)
            assert case.decodable
        # Prof constants: syn_scale0 and syn_step give alpha^(fcr*i) for every framed position.
        consts = prof_constants(prof, 16, 16)
        gf = prof.gf
        for b in range(prof.beats(16)):
            for lane in range(16):
                i = prof.position(16, b, lane)
                scale = gf.mul(consts["syn_scale0"][lane], gf.pow(consts["syn_step"], b))
                assert scale == gf.apow(prof.fcr * i)
        cross_check_libraries(prof, rng, trials=3)
        print("ok", prof.name)


if __name__ == "__main__":
    _self_test()
