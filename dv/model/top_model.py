"""Transaction-level reference model of the Etna-RS engine, written from the specification.

What it models:
  * the memory formats: descriptor, completion entry and status record (bit positions read from
    rtl/common/ers_pkg.sv), symbol packing of codewords and erasure bitmaps;
  * the codes: profiles, systematic encoding and errors-and-erasures decoding with the decision
    rules of the specification's "Decode pipeline" section (erasure overflow, degree failure,
    root count in the valid positions); every result is cross-checked against reedsolo and
    galois.ReedSolomon, so an error in this model stops the test instead of passing a design;
  * rebuild jobs: the position list checks and each codeword's rebuilt or fallback decision
    (the architecture chapter, "Rebuild path"), cross-checked the same way;
  * the queues: submission and completion rings, phase bits, per-queue completion order,
    completion entry contents, and the weighted round-robin share among backlogged queues.

The model never looks at the design: the test environment feeds it the jobs it submits and
compares what the design wrote in memory with what the model predicts.
"""

import re
import sys
from dataclasses import dataclass, field as dc_field
from pathlib import Path

import numpy as np


def _import_galois():
    """galois compiles its functions with numba, which cannot take the asserts that cocotb's
    pytest hook rewrites in every module imported after it is installed: import galois with
    the hook set aside."""
    hooks = [h for h in sys.meta_path if type(h).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        import galois
    finally:
        sys.meta_path[:0] = hooks
    return galois


galois = _import_galois()

_RS_INT_ARRAY = []


def _reedsolo():
    """reedsolo with its array constructor set to the integer-list one: the library switches one
    global constructor (bytes for GF(2^8), lists above) at every table set-up, so a GF(2^8)
    codec created after a GF(2^10) one would break the latter. Lists serve both fields."""
    import reedsolo
    if not _RS_INT_ARRAY:
        reedsolo.init_tables(prim=GF_POLY[10], c_exp=10)
        _RS_INT_ARRAY.append(reedsolo._bytearray)
    reedsolo._bytearray = _RS_INT_ARRAY[0]
    return reedsolo

ROOT = Path(__file__).resolve().parents[2]
PKG = ROOT / "rtl" / "common" / "ers_pkg.sv"
REG_PKG = ROOT / "rtl" / "common" / "ers_reg_pkg.sv"


# ------------------------------------------------------------------------------------------
# SystemVerilog package constants
# ------------------------------------------------------------------------------------------
_SV_NUM = re.compile(r"^(?:(\d+)?'([sS]?)([dhbDHB]))?([0-9a-fA-F_]+)$")


def sv_number(text):
    """Value of a SystemVerilog integer literal (285, 11'd285, 16'h0000, 'h40, 32'h4552_5331)."""
    text = text.strip()
    m = _SV_NUM.match(text)
    if not m:
        raise ValueError(f"not a literal: {text}")
    base = {"d": 10, "h": 16, "b": 2}[(m.group(3) or "d").lower()]
    return int(m.group(4).replace("_", ""), base)


def read_sv_constants(path):
    """localparam NAME = literal; and enum members NAME = literal of a package file."""
    consts = {}
    text = Path(path).read_text()
    text = re.sub(r"//.*", "", text)
    for m in re.finditer(r"localparam\s+(?:[\w:\[\]\s-]+?\s)?(\w+)\s*=\s*([^;]+);", text):
        try:
            consts[m.group(1)] = sv_number(m.group(2))
        except ValueError:
            pass
    for block in re.finditer(r"typedef\s+enum[^{]*\{([^}]*)\}", text):
        for m in re.finditer(r"(\w+)\s*=\s*([0-9']+[dhbDHB]?[0-9a-fA-F_]*)", block.group(1)):
            consts[m.group(1)] = sv_number(m.group(2))
    return consts


PKGC = read_sv_constants(PKG)
GF_POLY = {8: PKGC["GF8_POLY"], 10: PKGC["GF10_POLY"]}

OP_ENCODE = PKGC["OP_ENCODE"]
OP_DECODE = PKGC["OP_DECODE"]
OP_COMBINE = PKGC["OP_COMBINE"]
OP_REBUILD = PKGC["OP_REBUILD"]
CPL_OK = PKGC["CPL_OK"]
UNC_NONE = PKGC["UNC_NONE"]
UNC_ERASURE_OVF = PKGC["UNC_ERASURE_OVF"]
UNC_DEGREE_FAIL = PKGC["UNC_DEGREE_FAIL"]
UNC_ROOT_COUNT = PKGC["UNC_ROOT_COUNT"]
UNC_DISCARDED = PKGC["UNC_DISCARDED"]


class ModelError(Exception):
    """The reference implementations disagree: the test cannot tell what is right."""


# ------------------------------------------------------------------------------------------
# bit fields of little-endian structures
# ------------------------------------------------------------------------------------------
def get_bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put_bits(value, lsb, width, field):
    if field < 0 or field >= (1 << width):
        raise ValueError(f"field value {field} does not fit {width} bits")
    return value | (field << lsb)


def roundup16(x):
    return (x + 15) & ~15


@dataclass
class Descriptor:
    opcode: int
    prof: int
    count: int
    tag: int
    src0: int = 0
    src1: int = 0
    src2: int = 0
    bmp: int = 0
    dst: int = 0
    copies: int = 0
    bitmap: bool = False
    irq: bool = False
    strict: bool = False  # combine-and-decode: strict vote (ignored for the other opcodes)
    n_list: int = 0  # rebuild: entries of the erasure position list at `bmp`


    def pack(self):
        a = PKGC
        v = 0
        v = put_bits(v, a["DESC_OPCODE_LSB"], 4, self.opcode)
        v = put_bits(v, a["DESC_COPIES_LSB"], 2, self.copies)
        v = put_bits(v, a["DESC_FLAG_BITMAP"], 1, int(self.bitmap))
        v = put_bits(v, a["DESC_FLAG_IRQ"], 1, int(self.irq))
        v = put_bits(v, a["DESC_PROF_LSB"], 3, self.prof)
        v = put_bits(v, a["DESC_FLAG_STRICT"], 1, int(self.strict))
        v = put_bits(v, a["DESC_COUNT_LSB"], 16, self.count)
        v = put_bits(v, a["DESC_TAG_LSB"], 16, self.tag)
        v = put_bits(v, a["DESC_NLIST_LSB"], a["DESC_NLIST_W"], self.n_list)
        mask = (1 << a["DESC_ADDR_W"]) - 1
        for name, addr in (("SRC0", self.src0), ("SRC1", self.src1), ("SRC2", self.src2),
                           ("BMP", self.bmp), ("DST", self.dst)):
            v = put_bits(v, a[f"DESC_{name}_LSB"], a["DESC_ADDR_W"], addr & mask)
        return v.to_bytes(a["DESC_BYTES"], "little")


@dataclass
class Completion:
    tag: int
    status: int
    queue: int
    sq_head: int
    n_cw: int
    n_sym: int
    n_unc: int
    resp: int
    stream: int
    wrside: int
    phase: int
    reserved: int  # every bit outside the named fields

    FIELDS = (("tag", "CPL_TAG_LSB", 16), ("status", "CPL_STATUS_LSB", 8),
              ("queue", "CPL_QUEUE_LSB", 3), ("sq_head", "CPL_SQHEAD_LSB", 16),
              ("n_cw", "CPL_NCW_LSB", 16), ("n_sym", "CPL_NSYM_LSB", 32),
              ("n_unc", "CPL_NUNC_LSB", 16), ("resp", "CPL_RESP_LSB", 2),
              ("stream", "CPL_STREAM_LSB", 3), ("wrside", "CPL_WRSIDE", 1),
              ("phase", "CPL_PHASE", 1))

    @classmethod
    def unpack(cls, raw):
        v = int.from_bytes(bytes(raw), "little")
        vals = {}
        used = 0
        for name, lsb_name, width in cls.FIELDS:
            lsb = PKGC[lsb_name]
            vals[name] = get_bits(v, lsb, width)
            used |= ((1 << width) - 1) << lsb
        vals["reserved"] = v & ~used & ((1 << 128) - 1)
        return cls(**vals)

    def pack(self):
        v = 0
        for name, lsb_name, width in self.FIELDS:
            v = put_bits(v, PKGC[lsb_name], width, getattr(self, name))
        return (v | self.reserved).to_bytes(PKGC["CPL_BYTES"], "little")


@dataclass
class StatusRecord:
    cw_idx: int
    n_errors: int
    n_erasures: int
    uncorrectable: int
    reason: int
    rebuilt: int = 0  # rebuild job: decided by the rebuild unit
    fallback: int = 0  # rebuild job: decided by the errors-and-erasures path
    unchecked: int = 0  # rebuilt with e = n-k
    reserved: int = 0  # bits 63:39

    @classmethod
    def unpack(cls, raw):
        v = int.from_bytes(bytes(raw), "little")
        return cls(cw_idx=get_bits(v, 0, 16), n_errors=get_bits(v, 16, 8),
                   n_erasures=get_bits(v, 24, 8), uncorrectable=get_bits(v, 32, 1),
                   reason=get_bits(v, 33, 3), rebuilt=get_bits(v, 36, 1),
                   fallback=get_bits(v, 37, 1), unchecked=get_bits(v, 38, 1),
                   reserved=get_bits(v, 39, 25))

    def pack(self):
        v = self.cw_idx | (self.n_errors << 16) | (self.n_erasures << 24)
        v |= (self.uncorrectable << 32) | (self.reason << 33) | (self.rebuilt << 36)
        v |= (self.fallback << 37) | (self.unchecked << 38) | (self.reserved << 39)
        return v.to_bytes(PKGC["REC_BYTES"], "little")

    def flags(self):
        """Byte 4 bits 6:4 (rebuilt, fallback, unchecked), as the CW_DECISION trace event
        carries them in word 3 bits 6:4."""
        return self.rebuilt | self.fallback << 1 | self.unchecked << 2


# ------------------------------------------------------------------------------------------
# symbol packing
# ------------------------------------------------------------------------------------------
def pack_symbols(syms, m):
    """Dense LSB-first packing: symbol s in bits m*s..m*s+m-1; the last byte zero-filled."""
    if m == 8:
        return bytes(syms)
    v = 0
    for s, x in enumerate(syms):
        v |= (x & ((1 << m) - 1)) << (m * s)
    return v.to_bytes((len(syms) * m + 7) // 8, "little")


def unpack_symbols(data, count, m):
    if m == 8:
        return list(data[:count])
    v = int.from_bytes(bytes(data), "little")
    return [(v >> (m * s)) & ((1 << m) - 1) for s in range(count)]


def pack_bitmap(flags):
    """One bit per transmitted symbol, LSB first, on a byte boundary."""
    out = bytearray((len(flags) + 7) // 8)
    for s, f in enumerate(flags):
        if f:
            out[s // 8] |= 1 << (s % 8)
    return bytes(out)


def unpack_bitmap(data, count):
    return [bool(data[s // 8] >> (s % 8) & 1) for s in range(count)]


# ------------------------------------------------------------------------------------------
# Galois fields and codes
# ------------------------------------------------------------------------------------------
class GF:
    """GF(2^m) with alpha = 2 and the package polynomial; log / antilog tables."""

    _cache = {}

    def __new__(cls, m):
        if m not in cls._cache:
            obj = super().__new__(cls)
            obj._init(m)
            cls._cache[m] = obj
        return cls._cache[m]

    def _init(self, m):
        self.m = m
        self.poly = GF_POLY[m]
        self.order = (1 << m) - 1
        self.exp = [0] * (2 * self.order)
        self.log = [0] * (self.order + 1)
        x = 1
        for i in range(self.order):
            self.exp[i] = x
            self.log[x] = i
            x <<= 1
            if x >> m:
                x ^= self.poly
        if x != 1 or len(set(self.exp[:self.order])) != self.order:
            raise ModelError(f"polynomial {self.poly} is not primitive")
        for i in range(self.order, 2 * self.order):
            self.exp[i] = self.exp[i - self.order]

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[self.log[a] + self.log[b]]

    def inv(self, a):
        if a == 0:
            raise ZeroDivisionError
        return self.exp[(self.order - self.log[a]) % self.order]

    def apow(self, e):
        return self.exp[e % self.order]

    def poly_eval(self, p, x):
        """p[j] = coefficient of x^j."""
        acc = 0
        for c in reversed(p):
            acc = self.mul(acc, x) ^ c
        return acc

    def poly_mul(self, a, b):
        out = [0] * (len(a) + len(b) - 1)
        for i, x in enumerate(a):
            if x:
                for j, y in enumerate(b):
                    out[i + j] ^= self.mul(x, y)
        return out


def poly_degree(p):
    d = len(p) - 1
    while d > 0 and p[d] == 0:
        d -= 1
    return d


@dataclass(frozen=True)
class Profile:
    field: int  # 0 GF(2^8), 1 GF(2^10)
    n: int
    k: int
    fcr: int = 0
    punct: int = 0

    @property
    def m(self):
        return 10 if self.field else 8

    @property
    def nk(self):
        return self.n - self.k

    @property
    def t(self):
        return self.nk // 2

    @property
    def stored(self):
        return self.n - self.punct

    @property
    def cw_bytes(self):
        return (self.stored * self.m + 7) // 8

    @property
    def msg_bytes(self):
        return (self.k * self.m + 7) // 8

    @property
    def bmp_bytes(self):
        return (self.stored + 7) // 8

    def name(self):
        p = f", p={self.punct}" if self.punct else ""
        return f"RS({self.n},{self.k}) GF(2^{self.m}) fcr={self.fcr}{p}"


def profile_commit_ok(prof, t_max):
    """The commit check of the profile unit's chapter: n <= 2^m-1, 2 <= n-k <= 2*T_MAX,
    p < n-k, k >= 1. A failing commit leaves the profile INVALID and sets ERR_CAUSE.PROF_BAD."""
    return (prof.n <= (1 << prof.m) - 1 and 2 <= prof.n - prof.k <= 2 * t_max
            and prof.punct < prof.n - prof.k and prof.k >= 1)


SHIPPED_PROFILES = {
    "enterprise": [Profile(0, 255, 239), Profile(1, 528, 514)],
    "boot": [Profile(0, 255, 247), Profile(1, 528, 520)],
    # The wide configuration ships the enterprise profiles (architecture chapter,
    # "Configurations").
    "wide": [Profile(0, 255, 239), Profile(1, 528, 514)],
}


@dataclass
class DecodeResult:
    out: list  # n-p stored symbols written to the destination
    ok: bool
    reason: int
    n_err: int
    n_era: int
    changed: int = 0  # stored symbols that differ from the received ones
    rebuilt: bool = False  # rebuild job: values from the syndromes (record flag rebuilt)
    fallback: bool = False  # rebuild job: errors-and-erasures decision (record flag fallback)
    unchecked: bool = False  # rebuilt with e = n-k (record flag unchecked)


class RsCode:
    """One profile's code: encoding and the specified decision, cross-checked against reedsolo
    and galois.ReedSolomon."""

    _cache = {}

    def __new__(cls, prof):
        if prof not in cls._cache:
            obj = super().__new__(cls)
            obj._init(prof)
            cls._cache[prof] = obj
        return cls._cache[prof]

    def _init(self, prof):
        self.prof = prof
        self.gf = GF(prof.m)
        if not (prof.n <= self.gf.order and 2 <= prof.nk and prof.punct < prof.nk):
            raise ModelError(f"invalid profile {prof}")
        g = [1]
        for j in range(prof.nk):
            g = self.gf.poly_mul(g, [self.gf.apow(prof.fcr + j), 1])
        self.gen = g  # gen[j] = coefficient of x^j, gen[nk] = 1
        self._rs = None
        self._gl = None

    # -------------------------------------------------------------- reference libraries
    def reedsolo(self):
        if self._rs is None:
            p = self.prof
            self._rs = _reedsolo().RSCodec(nsym=p.nk, nsize=self.gf.order, fcr=p.fcr,
                                           prim=self.gf.poly, c_exp=p.m)
        _reedsolo()
        return self._rs

    def galois(self):
        if self._gl is None:
            p = self.prof
            field = galois.GF(2 ** p.m, irreducible_poly=self.gf.poly)
            self._gl = (field, galois.ReedSolomon(self.gf.order, self.gf.order - p.nk,
                                                  field=field, alpha=field(2), c=p.fcr))
        return self._gl

    # -------------------------------------------------------------- encoding
    def encode(self, msg, check=True):
        """k message symbols -> n-symbol codeword (transmission order, message first)."""
        p = self.prof
        if len(msg) != p.k:
            raise ValueError("message length")
        # m(x) x^(n-k) mod g(x) by long division, highest degree first.
        rem = [0] * p.nk
        for sym in msg:
            fb = sym ^ rem[-1]
            rem = [0] + rem[:-1]
            if fb:
                for j in range(p.nk):
                    rem[j] ^= self.gf.mul(fb, self.gen[j])
        cw = list(msg) + rem[::-1]
        if check:
            rs = self.reedsolo().encode(list(msg))
            if list(rs) != cw:
                raise ModelError(f"{p.name()}: encoding differs from reedsolo")
            field, gl = self.galois()
            if [int(x) for x in gl.encode(field(msg))] != cw:
                raise ModelError(f"{p.name()}: encoding differs from galois")
        return cw

    def transmitted(self, cw):
        """The stored symbols of a codeword: punctured parity (the last p symbols) dropped."""
        return list(cw[:self.prof.stored])

    # -------------------------------------------------------------- decoding
    def decode(self, stored, erasures=None, check=True):
        """Decision and output for n-p received symbols (transmission order) and their erasure
        flags. Punctured positions are erasures of value 0."""
        p = self.prof
        gf = self.gf
        era_flags = list(erasures) if erasures else [False] * p.stored
        if len(stored) != p.stored or len(era_flags) != p.stored:
            raise ValueError("received length")
        # r[i]: coefficient of x^i; transmission index s holds position n-1-s.
        r = [0] * p.n
        era_pos = []
        for s, x in enumerate(stored):
            i = p.n - 1 - s
            r[i] = x
            if era_flags[s]:
                era_pos.append(i)
        era_pos += list(range(p.punct))
        e = len(era_pos)
        res = self._decide(r, era_pos)
        if res is None:
            out = list(stored)
            reason = self._last_reason
            result = DecodeResult(out, False, reason, 0, e)
        else:
            corrected, n_err = res
            out = [corrected[p.n - 1 - s] for s in range(p.stored)]
            result = DecodeResult(out, True, UNC_NONE, n_err, e,
                                  sum(1 for a, b in zip(out, stored) if a != b))
        if check:
            self._cross_check(stored, era_flags, result)
        return result

    def _decide(self, r, era_pos):
        p = self.prof
        gf = self.gf
        nk = p.nk
        e = len(era_pos)
        if e > nk:
            self._last_reason = UNC_ERASURE_OVF
            return None
        synd = [gf.poly_eval(r, gf.apow(p.fcr + j)) for j in range(nk)]
        gamma = [1]
        for i in era_pos:
            gamma = gf.poly_mul(gamma, [1, gf.apow(i)])
        # Berlekamp-Massey seeded with the erasure locator (errors and erasures).
        lam = gamma[:] + [0] * (nk + 1 - len(gamma))
        bpoly = lam[:]
        big_l = e
        for rr in range(e, nk):
            delta = 0
            for j in range(0, rr + 1):
                if j < len(lam) and lam[j]:
                    delta ^= gf.mul(lam[j], synd[rr - j])
            xb = [0] + bpoly[:-1]
            if delta == 0:
                bpoly = xb
                continue
            new = [a ^ gf.mul(delta, b) for a, b in zip(lam, xb)]
            if 2 * big_l <= rr + e:
                dinv = gf.inv(delta)
                bpoly = [gf.mul(a, dinv) for a in lam]
                big_l = rr + 1 + e - big_l
            else:
                bpoly = xb
            lam = new
        deg = poly_degree(lam)
        if deg != big_l or 2 * big_l - e > nk:
            self._last_reason = UNC_DEGREE_FAIL
            return None
        roots = [i for i in range(p.n) if gf.poly_eval(lam, gf.apow(-i)) == 0]
        if len(roots) != deg:
            self._last_reason = UNC_ROOT_COUNT
            return None
        omega = gf.poly_mul(synd, lam)[:nk]
        dlam = [lam[j] if j % 2 == 1 else 0 for j in range(1, len(lam))]  # formal derivative
        corrected = list(r)
        era_set = set(era_pos)
        n_err = 0
        for i in roots:
            xinv = gf.apow(-i)
            num = gf.mul(gf.apow(i * (1 - p.fcr)), gf.poly_eval(omega, xinv))
            den = gf.poly_eval(dlam, xinv)
            if den == 0:
                raise ModelError("Forney denominator zero at a simple root")
            corrected[i] ^= gf.mul(num, gf.inv(den))
            if i not in era_set:
                n_err += 1
        for j in range(nk):
            if gf.poly_eval(corrected, gf.apow(p.fcr + j)) != 0:
                raise ModelError("corrected word is not a codeword")
        return corrected, n_err

    def _cross_check(self, stored, era_flags, result):
        """reedsolo and galois must agree with the decision and the output."""
        reedsolo = _reedsolo()
        p = self.prof
        full = list(stored) + [0] * p.punct
        era_idx = [s for s, f in enumerate(era_flags) if f] + list(range(p.stored, p.n))
        try:
            _, rs_cw, _ = self.reedsolo().decode(list(full), erase_pos=era_idx or None)
            rs_cw = list(rs_cw)
        except (reedsolo.ReedSolomonError, ValueError, IndexError, ZeroDivisionError):
            rs_cw = None
        field, gl = self.galois()
        era = np.zeros(p.n, dtype=bool)
        era[era_idx] = True
        try:
            gl_cw, nerr = gl.decode(field(full), erasures=era if era_idx else None,
                                    output="codeword", errors=True)
            gl_cw = [int(x) for x in gl_cw] if nerr >= 0 else None
        except (ValueError, np.linalg.LinAlgError):
            gl_cw = None
        for name, cw in (("reedsolo", rs_cw), ("galois", gl_cw)):
            if result.ok:
                if cw is None:
                    raise ModelError(f"{p.name()}: model corrects, {name} does not")
                if cw[:p.stored] != result.out:
                    raise ModelError(f"{p.name()}: {name} corrects differently")
            elif cw is not None and self._within_radius(full, era_idx, cw):
                # A library may "succeed" with a word outside the decoding radius (a root in
                # the shortened region, or 2v+e > n-k); only a codeword within the radius
                # proves the model wrong.
                raise ModelError(f"{p.name()}: model fails, {name} corrects within radius")

    def _within_radius(self, full, era_idx, cw):
        """cw is a codeword within the errors-and-erasures radius of the received word."""
        p = self.prof
        gf = self.gf
        poly = [cw[p.n - 1 - i] for i in range(p.n)]
        if any(gf.poly_eval(poly, gf.apow(p.fcr + j)) for j in range(p.nk)):
            return False
        era = set(era_idx)
        v = sum(1 for s in range(p.n) if s not in era and full[s] != cw[s])
        return 2 * v + len(era) <= p.nk

    # -------------------------------------------------------------- rebuild
    def erasure_solution(self, r, era_pos):
        """The values y_j at the e erasure positions i_j (e <= n-k, distinct) that the first e
        syndromes of r ask for: S_l = sum_j y_j X_j^(fcr+l), l < e, X_j = alpha^(i_j), solved
        by Gaussian elimination (independent of the locator forms the design uses). Returns
        {position: value}."""
        gf = self.gf
        p = self.prof
        e = len(era_pos)
        if e == 0:
            return {}
        synd = [gf.poly_eval(r, gf.apow(p.fcr + j)) for j in range(e)]
        rows = [[gf.apow((p.fcr + l) * i) for i in era_pos] + [synd[l]] for l in range(e)]
        for col in range(e):
            piv = next((rr for rr in range(col, e) if rows[rr][col]), None)
            if piv is None:
                raise ModelError("erasure system singular: a position listed twice")
            rows[col], rows[piv] = rows[piv], rows[col]
            inv = gf.inv(rows[col][col])
            rows[col] = [gf.mul(x, inv) for x in rows[col]]
            for rr in range(e):
                if rr != col and rows[rr][col]:
                    f = rows[rr][col]
                    rows[rr] = [a ^ gf.mul(f, b) for a, b in zip(rows[rr], rows[col])]
        return {i: rows[j][e] for j, i in enumerate(era_pos)}

    def rebuild(self, stored, listed, check=True):
        """The rebuild decision (the architecture chapter, "Rebuild path") for n-p received
        symbols (transmission order; the symbols at erased positions are whatever memory held)
        and the job's listed positions (valid and distinct). The erasures are the listed and
        the p punctured positions, e = n_list + p <= n-k. When a codeword agrees with the
        received word on every position that is not erased (the erasure-only solution is a
        codeword: the spare errata syndromes are zero; always so with e = n-k) the codeword
        is rebuilt: output that codeword, n_err 0, n_era e, unchecked when e = n-k.
        Otherwise the errors-and-erasures decision with the same erasures decides it (a
        fallback): decode() with its reasons and its cross-checks against reedsolo and
        galois. A rebuilt codeword is cross-checked against reedsolo's erasure-only decoder
        and galois' errors-and-erasures decoder."""
        p = self.prof
        gf = self.gf
        listed = list(listed)
        if len(set(listed)) != len(listed) or any(not p.punct <= i < p.n for i in listed):
            raise ValueError("rebuild positions must be valid and distinct")
        if len(stored) != p.stored:
            raise ValueError("received length")
        era_pos = sorted(listed) + list(range(p.punct))
        e = len(era_pos)
        if e > p.nk:
            raise ValueError("more rebuild erasures than n-k: a dispatch error")
        r = [0] * p.n
        for s, x in enumerate(stored):
            r[p.n - 1 - s] = x
        sol = self.erasure_solution(r, era_pos)
        corrected = list(r)
        for i, y in sol.items():
            corrected[i] ^= y
        is_cw = not any(gf.poly_eval(corrected, gf.apow(p.fcr + j)) for j in range(p.nk))
        # The specification's test: the spare errata syndromes, coefficients e..n-k-1 of
        # S(x) Gamma(x), are zero.
        synd = [gf.poly_eval(r, gf.apow(p.fcr + j)) for j in range(p.nk)]
        gamma = [1]
        for i in era_pos:
            gamma = gf.poly_mul(gamma, [1, gf.apow(i)])
        prod = gf.poly_mul(synd, gamma) + [0] * p.nk
        spare_zero = not any(prod[e:p.nk])
        if spare_zero != is_cw:
            state = "zero" if spare_zero else "not zero"
            raise ModelError(f"{p.name()}: spare errata syndromes {state}, but the "
                             f"erasure-only solution {'is' if is_cw else 'is not'} a codeword")
        if not is_cw:
            flags = [(p.n - 1 - s) in listed for s in range(p.stored)]
            res = self.decode(stored, flags, check=check)
            res.fallback = True
            return res
        out = [corrected[p.n - 1 - s] for s in range(p.stored)]
        res = DecodeResult(out, True, UNC_NONE, 0, e,
                           sum(1 for a, b in zip(out, stored) if a != b), rebuilt=True,
                           unchecked=(e == p.nk))
        if check:
            self._cross_check_rebuild(stored, era_pos, corrected)
        return res

    def _cross_check_rebuild(self, stored, era_pos, corrected):
        """reedsolo's erasure-only decoder and galois' errors-and-erasures decoder give the
        rebuilt codeword (e <= n-k erasures and no error: the only codeword in the radius)."""
        reedsolo = _reedsolo()
        p = self.prof
        full = list(stored) + [0] * p.punct
        era_idx = sorted(p.n - 1 - i for i in era_pos)
        want = [corrected[p.n - 1 - s] for s in range(p.n)]
        try:
            _, rs_cw, _ = self.reedsolo().decode(list(full), erase_pos=era_idx or None,
                                                 only_erasures=True)
            rs_cw = list(rs_cw)
        except (reedsolo.ReedSolomonError, ValueError, IndexError, ZeroDivisionError):
            rs_cw = None
        field, gl = self.galois()
        era = np.zeros(p.n, dtype=bool)
        era[era_idx] = True
        try:
            gl_cw, nerr = gl.decode(field(full), erasures=era if era_idx else None,
                                    output="codeword", errors=True)
            gl_cw = [int(x) for x in gl_cw] if nerr >= 0 else None
        except (ValueError, np.linalg.LinAlgError):
            gl_cw = None
        for name, cw in (("reedsolo", rs_cw), ("galois", gl_cw)):
            if cw != want:
                raise ModelError(f"{p.name()}: {name} rebuilds differently "
                                 f"({len(era_pos)} erasures)")


# ------------------------------------------------------------------------------------------
# jobs and queues
# ------------------------------------------------------------------------------------------
@dataclass
class JobExpect:
    """What one job must leave behind."""
    queue: int
    tag: int
    desc: Descriptor
    prof: Profile
    status: int = CPL_OK
    dst_bytes: bytes = b""  # count x cw_bytes at desc.dst
    records: list = dc_field(default_factory=list)  # StatusRecord per codeword (decode jobs)
    n_sym: int = 0
    n_unc: int = 0
    sq_index: int = 0  # ring index of the descriptor
    results: list = dc_field(default_factory=list)  # DecodeResult per codeword
    codewords: list = dc_field(default_factory=list)  # stored symbols per codeword (encode)
    outcomes: list = None  # Outcome list when an error or abort may end the job (see below)

    @property
    def n_cw(self):
        """Codewords processed: all of them, none when the descriptor check failed."""
        return self.desc.count if self.status == CPL_OK else 0

    @property
    def rec_addr(self):
        return self.desc.dst + roundup16(self.desc.count * self.prof.cw_bytes)

    def record_bytes(self):
        return b"".join(r.pack() for r in self.records)


# The erasure count of a codeword saturates at 2^CNT_W-1 = 63 (the erasure unit's chapter:
# the count runs on past n-k, saturating, for the overflow decision and the record).
ERA_COUNT_MAX = (1 << PKGC["CNT_W"]) - 1


def expect_decode_job(queue, tag, desc, prof, received, erasures=None):
    """received: list of n-p symbol lists per codeword; erasures: list of flag lists."""
    code = RsCode(prof)
    job = JobExpect(queue=queue, tag=tag, desc=desc, prof=prof)
    out = bytearray()
    for c, rx in enumerate(received):
        era = erasures[c] if erasures else None
        res = code.decode(rx, era)
        job.results.append(res)
        out += pack_symbols(res.out, prof.m)
        rec = StatusRecord(cw_idx=c, n_errors=res.n_err if res.ok else 0,
                           n_erasures=min(res.n_era, ERA_COUNT_MAX),
                           uncorrectable=int(not res.ok),
                           reason=res.reason)
        job.records.append(rec)
        if res.ok:
            job.n_sym += res.n_err + res.n_era
        else:
            job.n_unc += 1
    job.dst_bytes = bytes(out)
    return job


CPL_BAD_LIST = PKGC["CPL_BAD_LIST"]
LIST_ENTRY_POS_BITS = 10  # an entry's bits 15:10 must be zero


def pack_position_list(entries):
    """The erasure position list in memory: 16-bit little-endian entries."""
    return b"".join((x & 0xFFFF).to_bytes(2, "little") for x in entries)


def list_dispatch_error(prof, n_list, list_addr):
    """The dispatch check of a rebuild descriptor: n_list + p > n-k or an odd list address
    (completion BAD_LIST with no data traffic)."""
    return n_list + prof.punct > prof.nk or list_addr & 1 == 1


def list_entry_errors(prof, entries):
    """Why a position list read from memory is bad (empty: it is good): an entry out of range
    (bits 15:10 set, below p or at or above n) or a position listed twice."""
    errs = []
    seen = set()
    for q, x in enumerate(entries):
        if x >> LIST_ENTRY_POS_BITS or not prof.punct <= x < prof.n:
            errs.append(f"entry {q} = {x} out of range")
        elif x in seen:
            errs.append(f"entry {q} = {x} repeated")
        seen.add(x)
    return errs


def rebuild_record(c, res):
    """The status record of rebuild codeword c decided as `res` says."""
    return StatusRecord(cw_idx=c, n_errors=res.n_err if res.ok else 0,
                        n_erasures=min(res.n_era, ERA_COUNT_MAX), uncorrectable=int(not res.ok),
                        reason=res.reason, rebuilt=int(res.rebuilt),
                        fallback=int(res.fallback), unchecked=int(res.unchecked))


def expect_rebuild_job(queue, tag, desc, prof, received, entries):
    """A rebuild job (opcode 4): received[c] the n-p stored symbols of codeword c as memory
    holds them, entries the position list as written at desc.bmp (desc.n_list of them). A list
    that fails the dispatch check or the entry check gives status BAD_LIST, zero counts and no
    output: the rebuild unit reports a bad list before any decision of the job, so no
    codeword or record of it is written (the architecture chapter, "Rebuild path"). Otherwise
    every codeword is decided by RsCode.rebuild and the job's counts are those of a decode
    job."""
    if desc.opcode != OP_REBUILD:
        raise ValueError("expect_rebuild_job takes rebuild descriptors")
    if len(entries) != desc.n_list:
        raise ValueError("the list holds n_list entries")
    job = JobExpect(queue=queue, tag=tag, desc=desc, prof=prof)
    job.entries = list(entries)
    if list_dispatch_error(prof, desc.n_list, desc.bmp):
        job.status = CPL_BAD_LIST
        job.list_error = "dispatch"
        return job
    if list_entry_errors(prof, entries):
        job.status = CPL_BAD_LIST
        job.list_error = "entries"
        return job
    job.list_error = None
    code = RsCode(prof)
    out = bytearray()
    for c, rx in enumerate(received):
        res = code.rebuild(rx, entries)
        job.results.append(res)
        out += pack_symbols(res.out, prof.m)
        job.records.append(rebuild_record(c, res))
        if res.ok:
            job.n_sym += res.n_err + res.n_era
        else:
            job.n_unc += 1
    job.dst_bytes = bytes(out)
    return job


def expect_encode_job(queue, tag, desc, prof, messages):
    """messages: list of k-symbol lists per codeword. The engine writes each codeword's stored
    symbols (message, then the n-k-p unpunctured parity symbols) contiguously at the
    destination; encode jobs have no status records. RsCode.encode compares every codeword
    with reedsolo and galois.ReedSolomon."""
    code = RsCode(prof)
    job = JobExpect(queue=queue, tag=tag, desc=desc, prof=prof)
    job.codewords = [code.transmitted(code.encode(msg)) for msg in messages]
    job.dst_bytes = b"".join(pack_symbols(cw, prof.m) for cw in job.codewords)
    return job


@dataclass(frozen=True)
class Outcome:
    """A completion the specification allows for a job that an AXI error or a queue abort may
    end: the status and, for a read or write error only, the AXI response, the stream (the read
    stream, or the write channel of a write error) and the write flag; tag None is the
    descriptor's tag (a failed descriptor fetch reports tag 0). A job that ends with an error
    status moves no data after its failure: each byte of its destination and status records is
    either the model's value or what the memory held before (failed_job_output says which
    codewords may be written at all once the split of its codewords is known); its counts are
    zero (the memory formats chapter, completion entry)."""
    status: int
    resp: int = 0
    stream: int = 0
    wrside: int = 0
    tag: int = None


def discarded_record(c):
    """The status record the codeword buffer forms for discarded codeword c (uncorrectable,
    reason UNC_DISCARDED); the record gatherer drops it, so it never reaches memory."""
    return StatusRecord(cw_idx=c, n_errors=0, n_erasures=0, uncorrectable=1,
                        reason=UNC_DISCARDED)


def failed_job_output(job, decided):
    """What a decode or combine-and-decode job ended by an AXI error or an abort may leave at
    its destination, once the split of its codewords is known (the architecture chapter,
    "Codewords of a failed job"): only codewords 0..decided-1 were decided before the failure
    and released with output, so only their data bytes and status records may be written, each
    byte as the model says (the write engine may still cut any of them, within a codeword or a
    record: zero strobes on the failed job's bursts); a discarded codeword is
    released without output and its record is dropped, so nothing of codewords decided.. is
    ever written. Returns [(byte offset from desc.dst, model bytes, may be written)]: one entry
    per codeword's data, then one per status record."""
    cwb = job.prof.cw_bytes
    out = []
    for c in range(job.desc.count):
        out.append((c * cwb, job.dst_bytes[c * cwb:(c + 1) * cwb], c < decided))
    base = job.rec_addr - job.desc.dst
    for c, rec in enumerate(job.records):
        out.append((base + 8 * c, rec.pack(), c < decided))
    return out


CPL_READ_ERROR = PKGC["CPL_READ_ERROR"]
CPL_WRITE_ERROR = PKGC["CPL_WRITE_ERROR"]
CPL_ABORTED = PKGC["CPL_ABORTED"]
CPL_PARITY = PKGC["CPL_PARITY"]
# RAM numbers of the parity reports (par_ram_e; Architecture, "RAM parity").
PAR_RAMS = ("ROB", "WBUF_DATA", "WBUF_REC", "WBUF_CPL", "CBUF", "ERRATA", "EFLAGS", "PREFETCH",
            "TRACE")
PAR = {name: PKGC[f"PAR_{name}"] for name in PAR_RAMS}


def parity_outcome(ram, tag=None):
    """The completion of a job (or a descriptor) ended by a parity error of RAM `ram` (the
    memory formats chapter, completion entry): status PARITY, the RAM in bits 115:112 in place
    of resp and stream (so resp holds its bits 1:0 and stream its bits 3:2, stream bit 2 and
    the write flag zero), counts zero; tag None is the descriptor's, 0 for a descriptor whose
    tag was lost."""
    if not 0 <= ram < PKGC["N_PAR_RAMS"]:
        raise ValueError(f"no RAM {ram}")
    lsb = PKGC["CPL_PAR_RAM_LSB"] - PKGC["CPL_RESP_LSB"]
    v = ram << lsb
    return Outcome(CPL_PARITY, v & 3, v >> 2, 0, tag)


def parity_ram(cpl):
    """The RAM field (bits 115:112) of a completion with status PARITY."""
    v = cpl.resp | cpl.stream << 2
    lsb = PKGC["CPL_PAR_RAM_LSB"] - PKGC["CPL_RESP_LSB"]
    return (v >> lsb) & ((1 << PKGC["PAR_RAM_W"]) - 1)


def allowed_outcomes(job):
    return job.outcomes if job.outcomes is not None else [Outcome(job.status)]


def error_outcome(side, axi_id, resp, tag=None):
    """The outcome of an error response given on a read burst of stream axi_id (ARID is the
    read stream) or a write burst of channel axi_id (AWID is the write channel)."""
    if side == "r":
        return Outcome(CPL_READ_ERROR, resp, axi_id, 0, tag)
    return Outcome(CPL_WRITE_ERROR, resp, axi_id, 1, tag)


def completion_mismatch(job, cpl):
    """Why the completion entry cpl is not one the job may get (empty list: it is), and the
    outcome it matched."""
    errs = []
    for out in allowed_outcomes(job):
        tag = job.tag if out.tag is None else out.tag
        if cpl.status != out.status or cpl.tag != tag:
            continue
        detail = (out.resp, out.stream, out.wrside)
        if (cpl.resp, cpl.stream, cpl.wrside) != detail:
            continue
        if out.status == job.status:
            # The status known in advance (OK, or a descriptor check): exact counts.
            want = {"n_cw": job.n_cw, "n_sym": job.n_sym, "n_unc": job.n_unc}
            for name, val in want.items():
                if getattr(cpl, name) != val:
                    errs.append(f"{name} = {getattr(cpl, name)}, expected {val}")
        else:
            # Ended by an error or an abort: the counts are zero.
            for name in ("n_cw", "n_sym", "n_unc"):
                if getattr(cpl, name):
                    errs.append(f"{name} = {getattr(cpl, name)} for a job ended by status "
                                f"{out.status}, expected 0")
        return errs, out
    shown = ", ".join(f"status {o.status} resp {o.resp} stream {o.stream} write {o.wrside}"
                      f"{'' if o.tag is None else ' tag %d' % o.tag}"
                      for o in allowed_outcomes(job))
    return [f"status {cpl.status} resp {cpl.resp} stream {cpl.stream} write {cpl.wrside} tag "
            f"0x{cpl.tag:04x}: not an allowed outcome ({shown})"], None


def expect_completion(job, phase):
    return Completion(tag=job.tag, status=job.status, queue=job.queue, sq_head=0,
                      n_cw=job.n_cw, n_sym=job.n_sym,
                      n_unc=job.n_unc, resp=0, stream=0, wrside=0, phase=phase, reserved=0)


class QueueModel:
    """Software view of one queue: rings, phase, jobs in flight in submission order."""

    def __init__(self, q, sq_base, sq_size, cq_base, cq_size):
        self.q = q
        self.sq_base = sq_base
        self.sq_size = sq_size
        self.cq_base = cq_base
        self.cq_size = cq_size
        self.sq_tail = 0
        self.sq_head = 0  # last head reported by a completion
        self.cq_head = 0
        self.phase = 1
        self.pending = []  # JobExpect in submission order, not yet completed
        self.completed = []

    def sq_free(self):
        return (self.sq_head - self.sq_tail - 1) % self.sq_size

    def cq_entry_addr(self):
        return self.cq_base + self.cq_head * PKGC["CPL_BYTES"]

    def desc_addr(self, index):
        return self.sq_base + index * PKGC["DESC_BYTES"]

    def push(self, job):
        if self.sq_free() == 0:
            raise RuntimeError("submission ring full")
        job.sq_index = self.sq_tail
        self.sq_tail = (self.sq_tail + 1) % self.sq_size
        self.pending.append(job)
        return job.sq_index

    def pop(self):
        """The next completion in submission order; advances head and phase."""
        job = self.pending.pop(0)
        self.completed.append(job)
        self.cq_head = (self.cq_head + 1) % self.cq_size
        if self.cq_head == 0:
            self.phase ^= 1
        return job

    def sq_head_ok(self, job, sq_head):
        """The reported SQ head has passed the job's descriptor and not the tail."""
        after = (job.sq_index + 1) % self.sq_size
        return (sq_head - after) % self.sq_size <= (self.sq_tail - after) % self.sq_size


def wrr_share(weights, backlogged):
    """Expected fraction of dispatches per queue when the queues in `backlogged` always have
    work: proportional to the weights (a weight register of 0 counts as 1 is not assumed)."""
    total = sum(weights[q] for q in backlogged)
    return {q: (weights[q] / total if total else 0.0) for q in backlogged}


# ------------------------------------------------------------------------------------------
# combine-and-decode
# ------------------------------------------------------------------------------------------
def vote_copies(copies, strict=False):
    """The combiner's per-symbol vote over 2 or 3 received copies (lists of n-p stored symbols),
    as the memory formats chapter (descriptor flag "strict") and the read combiner's chapter
    specify. Majority vote (strict False): with three copies the majority symbol where two
    agree, and where no two agree an erasure carrying copy 0's symbol; with two copies a
    disagreement is an erasure carrying copy 0's symbol. Strict vote: every symbol on which the
    copies do not all agree is an erasure; the symbol is still the majority one where two of
    three agree, copy 0's where no two agree (with two copies the two votes are the same).
    Returns (symbols, erasure flags)."""
    if len(copies) not in (2, 3) or len({len(c) for c in copies}) != 1:
        raise ValueError("2 or 3 copies of one length")
    out, era = [], []
    for syms in zip(*copies):
        a = syms[0]
        all_agree = all(x == a for x in syms[1:])
        if len(syms) == 2:
            out.append(a)
            era.append(not all_agree)
        elif a in syms[1:]:
            out.append(a)
            era.append(strict and not all_agree)
        elif syms[1] == syms[2]:
            out.append(syms[1])
            era.append(strict)
        else:
            out.append(a)
            era.append(True)
    return out, era


def expect_combine_job(queue, tag, desc, prof, copies, bitmaps=None):
    """copies: per codeword, the list of 2 or 3 received copies; bitmaps: per codeword the
    bitmap's erasure flags (or None). The vote is the descriptor's (desc.strict: strict vote,
    else majority vote); the voted word, with the disagreement erasures OR the bitmap, is
    decoded as a decode job's codeword (punctured parity adds its erasures)."""
    if desc.opcode != OP_COMBINE:
        raise ValueError("expect_combine_job takes combine-and-decode descriptors")
    voted, flags = [], []
    for c, cps in enumerate(copies):
        syms, era = vote_copies(cps, strict=desc.strict)
        if bitmaps:
            era = [a or b for a, b in zip(era, bitmaps[c])]
        voted.append(syms)
        flags.append(era)
    job = expect_decode_job(queue, tag, desc, prof, voted, flags)
    job.voted = voted
    job.flags = flags
    return job
