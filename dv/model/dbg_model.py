"""Transaction-level model of the debug and performance monitor and of the interrupt
coalescing, written from the specification (the monitor unit's chapter, the register map and
the queue manager's chapter on completion events).

The model is fed, never the design's state: the jobs the test submits (with the top model's
per-codeword decisions, dv/model/top_model.py), the handshakes the AXI monitor saw on the
manager port, and the cycles at which the test issued its register writes. From them it
predicts:
  * every event counter: codewords by opcode, the corrected-symbol histogram (one bin per
    count 0..T_MAX, one for uncorrectable codewords), erasures used, uncorrectables by reason,
    AXI read and write beats and error responses;
  * the sum over snapshot-and-clear periods (every event counts in exactly one period);
  * the trace: the entries of every job in the orders the specification fixes;
  * completion-interrupt coalescing: the cycle of every interrupt event of a queue from the
    cycles at which its completion entries landed.
"""

from collections import Counter
from dataclasses import dataclass, field

from model.top_model import GF_POLY as PKGC_POLY
from model.top_model import OP_COMBINE, OP_DECODE, OP_ENCODE, PKGC


# ------------------------------------------------------------------------------------------
# counters
# ------------------------------------------------------------------------------------------
class CounterModel:
    """Totals of the event counters over a run."""

    def __init__(self, t_max):
        self.t_max = t_max
        self.cw = Counter()  # opcode -> codewords
        self.hist = [0] * (t_max + 2)  # bins 0..t_max, then uncorrectable
        self.erasures = 0
        self.unc = Counter()  # reason -> codewords
        self.jobs = []

    def add_job(self, job):
        """A job whose codewords all passed the pipeline (completion status OK)."""
        self.jobs.append(job)
        op = job.desc.opcode
        self.cw[op] += job.desc.count
        if op == OP_ENCODE:
            return
        for res in job.results:
            if res.ok:
                corrected = res.n_err + res.n_era
                self.hist[min(corrected, self.t_max * 2)
                          if corrected <= self.t_max else self._bin(corrected)] += 1
                self.erasures += res.n_era
            else:
                self.hist[self.t_max + 1] += 1
                self.unc[res.reason] += 1
                self.erasures += self._unc_erasures(res)

    def _bin(self, corrected):
        """Corrected-symbol counts above T_MAX (2v+e up to 2*T_MAX with erasures) fall in the
        last count bin, as the specification's histogram defines it (see bin_of)."""
        return self.bin_of(corrected)

    def bin_of(self, corrected):
        return min(corrected, self.t_max)

    @staticmethod
    def _unc_erasures(res):
        return res.n_era

    @staticmethod
    def axi_counts(monitor):
        """Beats and error responses the manager port handshook (the AXI monitor's record)."""
        return {
            "rd_beats": len(monitor.r),
            "wr_beats": len(monitor.w),
            "rd_err": sum(1 for b in monitor.r if b.resp >= 2),
            "wr_err": sum(1 for b in monitor.b if b.resp >= 2),
        }


# ------------------------------------------------------------------------------------------
# completion-interrupt coalescing
# ------------------------------------------------------------------------------------------
@dataclass
class CoalesceModel:
    """Coalescing of one queue: an interrupt event when max(COUNT, 1) entries that asked for
    an interrupt are pending, or, with fewer, TIMEOUT core cycles after the first pending one
    landed (TIMEOUT 0: at once). An event clears the pending entries."""

    count: int
    timeout: int
    pending: int = 0
    first: int = None
    events: list = field(default_factory=list)

    def set(self, count, timeout, cycle=None):
        """A COAL write: the new thresholds apply to the entries already pending."""
        self.advance(cycle)
        self.count, self.timeout = count, timeout
        if self.pending and self.pending >= max(self.count, 1):
            self._fire(cycle)

    def advance(self, cycle):
        """Time passes up to `cycle`: a pending timeout that expired fires."""
        if cycle is None or not self.pending or self.timeout == 0:
            return
        due = self.first + self.timeout
        if due <= cycle:
            self._fire(due)

    def land(self, cycle, irq=True):
        """A completion entry landed (its write response) at `cycle`."""
        self.advance(cycle)
        if not irq:
            return
        if not self.pending:
            self.first = cycle
        self.pending += 1
        if self.pending >= max(self.count, 1) or self.timeout == 0:
            self._fire(cycle)

    def _fire(self, cycle):
        self.events.append(cycle)
        self.pending = 0
        self.first = None


def completion_landings(monitor, cq_base, cq_bytes):
    """Core cycles of the write responses of the completion-entry bursts written into the ring
    [cq_base, cq_base + cq_bytes), in order. Responses of one ID come in the order of their
    AWs, so the n-th B of the completion channel belongs to its n-th AW."""
    wid = PKGC["WC_CPL"]
    aws = [a for a in monitor.aw if a.id == wid]
    bs = [b for b in monitor.b if b.id == wid]
    lo, hi = cq_base % (1 << 40), (cq_base % (1 << 40)) + cq_bytes
    return [b.cycle for a, b in zip(aws, bs) if lo <= a.addr % (1 << 40) < hi]


OPCODES = {"encode": OP_ENCODE, "decode": OP_DECODE, "combine": OP_COMBINE}


# ------------------------------------------------------------------------------------------
# halt snapshot: what the decoder must hold for a codeword, from galois
# ------------------------------------------------------------------------------------------
@dataclass
class HaltExpect:
    syndromes: list  # S_0..S_{n-k-1}
    modified: list  # T(x) = S(x) Gamma(x) mod x^(n-k), coefficients 0..n-k-1
    erasure_locator: list  # Gamma(x), coefficients 0..e
    locator: list  # errata locator Lambda(x) = Gamma(x) prod(1 + X x), coefficients 0..v+e
    evaluator: list  # Omega(x) = S(x) Lambda(x) mod x^(n-k), coefficients 0..n-k-1
    n_erasures: int
    degree: int


def halt_expect(prof, received, era_flags, err_positions):
    """The decoder quantities of one codeword computed with galois from the received word
    (transmission order), its erasure flags and the transmission indices of its errors (the
    symbols that differ from the transmitted codeword outside the erasures); punctured parity
    positions are erasures. Only meaningful for a correctable codeword (2v+e <= n-k): the
    locator is then the unique errata locator, whatever the solver's route to it."""
    from model.top_model import galois  # the hook-safe import of the top model

    field = galois.GF(2 ** prof.m, irreducible_poly=PKGC_POLY[prof.m])
    alpha = field.primitive_element
    if int(alpha) != 2:
        alpha = field(2)
    nk = prof.nk
    n = prof.n
    r = [0] * n
    for s, x in enumerate(received):
        r[n - 1 - s] = x
    rpoly = galois.Poly(field(r[::-1]))  # highest degree first
    synd = [int(rpoly(alpha ** (prof.fcr + j))) for j in range(nk)]
    era = [n - 1 - s for s, f in enumerate(era_flags) if f] + list(range(prof.punct))
    errs = [n - 1 - s for s in err_positions]
    one = galois.Poly([1], field=field)

    def locator_of(positions):
        p = one
        for i in positions:
            p = p * galois.Poly([alpha ** i, 1], field=field)  # 1 + alpha^i x
        return p

    def coeffs(p, length=None):
        c = [int(x) for x in p.coeffs[::-1]]  # lowest degree first
        if length is not None:
            c = (c + [0] * length)[:length]
        return c

    spoly = galois.Poly(field(synd[::-1]), field=field)
    xnk = galois.Poly.Degrees([nk], field=field)
    gamma = locator_of(era)
    lam = gamma * locator_of(errs)
    return HaltExpect(
        syndromes=synd,
        modified=coeffs((spoly * gamma) % xnk, nk),
        erasure_locator=coeffs(gamma, len(era) + 1),
        locator=coeffs(lam, len(era) + len(errs) + 1),
        evaluator=coeffs((spoly * lam) % xnk, nk),
        n_erasures=len(era),
        degree=len(era) + len(errs),
    )


def same_up_to_scale(got, want, gf_mul, gf_inv):
    """got is c * want for one non-zero field constant c (an inversionless solver's locator
    and evaluator carry a common factor); returns c, or None."""
    lead = next((i for i, w in enumerate(want) if w), None)
    if lead is None or lead >= len(got) or not got[lead]:
        return None
    c = gf_mul(got[lead], gf_inv(want[lead]))
    width = max(len(got), len(want))
    g = list(got) + [0] * (width - len(got))
    w = list(want) + [0] * (width - len(want))
    return c if all(gi == gf_mul(c, wi) for gi, wi in zip(g, w)) else None
