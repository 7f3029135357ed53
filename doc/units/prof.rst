Profile and generator unit (ers_prof)
=====================================

Function
--------

``ers_prof`` holds the profile table (``N_PROFILES`` code profiles: field, ``n``, ``k``, first
consecutive root ``fcr``, punctured parity count ``p``), answers the profile registers, computes
each committed profile's constants for the datapath (``ers_prof_if``) and keeps the profile
lock (use counts of jobs in flight).

Shipped profiles
  Profile 0 is GF(2^8) ``n = 255``, profile 1 GF(2^10) ``n = 528``, both ``fcr = 0``, ``p = 0``,
  with the reference documents' ``n-k`` (16 and 14) where ``T_MAX`` allows it (enterprise:
  RS(255,239), RS(528,514)) and ``n-k = 2*T_MAX`` otherwise (boot: RS(255,247),
  RS(528,520)). They reset to ``PS_COMPUTING`` and are computed by the same engines as a
  commit, lowest index first; every other profile resets to zero fields and ``PS_INVALID``. A
  profile is never ``PS_VALID`` with constants of other fields.

Registers
---------

Profile ``p`` at ``0x2000 + p x 0x20`` (the full 16-bit offset on the register bus; bits 1:0
of the address are ignored, byte strobes select the bytes written):

======  ======  ============================================================================
offset  name    behaviour
======  ======  ============================================================================
0x00    FIELD   RW, bit 0. A write makes the profile ``PS_INVALID``.
0x04    N       RW, bits 9:0. Same.
0x08    K       RW, bits 9:0. Same.
0x0C    FCR     RW, bits 9:0. Same.
0x10    PUNCT   RW, bits 5:0. Same.
0x14    COMMIT  WO, reads 0. Writing bit 0 = 1 checks ``n <= 2^m-1``, ``2 <= n-k <= 2*T_MAX``,
                ``p < n-k``, ``k >= 1``. Pass: ``PS_COMPUTING``, then ``PS_VALID`` when every
                constant is written. Fail: the profile stays ``PS_INVALID``, the write is
                answered OKAY (it is not refused) and ``err_bad`` pulses
                (ERR_CAUSE.PROF_BAD). ``k >= 1`` is the unit's addition to the register
                map's checks: a code without message symbols has no encode or decode job.
0x18    STATE   RO: 1:0 state, 8 locked (use count > 0), 23:16 use count. A write is
                ignored (answered OKAY) unless the profile is locked or computing.
======  ======  ============================================================================

A write to any register of a profile that is locked, computing, or acquired in the same cycle
is refused: SLVERR and an ``err_locked`` pulse. Reads are always answered. Offsets 0x1C, profile
indices from ``N_PROFILES`` on and addresses outside ``0x2000-0x2FFF`` answer SLVERR. An access is
answered two cycles after ``req`` rises (the first cycle decodes and checks the addressed
profile's fields, the second applies the write and registers ``ack``, ``rdata``, ``err``).

Lock
----

``acq_valid``/``acq_prof`` raise and ``rel_valid``/``rel_prof`` lower a profile's 8-bit use count;
both may come in one cycle, for the same or different profiles. The queue manager acquires
only a valid profile, and checks ``PS_VALID`` in the same cycle as it raises ``acq_valid``: a
register write in that cycle is refused, so no write can slip between the check and the lock.
A job whose profile is ``PS_COMPUTING`` at the queue manager's check is returned to its queue,
which waits until the profile leaves ``PS_COMPUTING``; other queues keep dispatching (queue
manager chapter, "Profile wait"). Jobs in flight keep their profile locked, so a rewrite of the
profile is refused (SLVERR, ERR_CAUSE.PROF_LOCKED) until the last of them has completed; the
same write is then taken and its commit recomputes the constants.

Constants
---------

For the profile being computed, with ``z = (-n) mod P`` (a mask of ``-n``, ``P`` a power of
two), ``e = n+z-1`` and ``c = fcr+n-k``:

==================  ==========================================  =============================
constant            value                                       computed by
==================  ==========================================  =============================
nk, pad             ``n-k``, ``z``                              subtract, mask
beats, enc_beats    ``(n+z)/P``, ``ceil(k/P)``                  shifts
cw_bytes            ``ceil(m(n-p)/8)``                          ``t + ((2t+7) >> 3)`` (GF(2^10))
msg_bytes           ``ceil(mk/8)``                              the same with ``k``
bmp_bytes           ``ceil((n-p)/8)``                           add, shift
syn_scale0[l]       ``alpha^(fcr(e-l))``                        ``A^e``, then ``x A^-1`` per lane
syn_step            ``alpha^(-fcr P)``                          ``(A^-1)^P``
pos_top             ``alpha^e``                                 power
chien_off[j]        ``alpha^(-je)``                             ``(alpha^-e)^j``, series
forney0[l]          ``alpha^(-c(e-l))``                         ``F^e``, then ``x F^-1`` per lane
forney_step         ``alpha^(cP)``                              ``(F^-1)^P``
gen[j]              coefficient ``j`` of                        generator engine
                    ``prod_{j<n-k} (x - alpha^(fcr+j))``
==================  ==========================================  =============================

(``A = alpha^fcr``, ``F = alpha^-c``.) The tables are registers; an entry is written only
while its profile is ``PS_COMPUTING`` and is stable while the profile is ``PS_VALID``.

Engines
-------

``ers_prof_eng`` (constant engine, one variable multiplier)
  Three integer cycles (masks, shifts and adds only: no divide or modulo on signals), then
  thirteen operations in a fixed order. A power ``b^x`` runs square-and-multiply over 11
  exponent bits, two multiplies per bit (``acc*acc``, then ``acc*b`` or ``acc*1`` by the
  exponent's top bit, the exponent register shifting left); a series multiplies by a constant
  factor once per element and writes each element. Inverse powers use ``alpha^-1`` of the field
  as the base, so no inversion is needed. The engine starts the generator engine in the cycle
  after ``alpha^fcr`` is known (from its register, so the generator's first-root constant
  multiplier does not follow the engine's multiplier) and finishes when both are done: about
  300 cycles per profile.

  Reset: the sequence state (state, operation) and the step counters (exponent bit, square or
  multiply phase, series index) are reset: the counters decide when an operation is done, so
  they are control state, and are loaded again at the start of every operation. The
  accumulator, base, exponent and the results are datapath registers, loaded at the start of
  an operation or enabled while it runs. Without the reset of the counters, the synthesized
  boot netlist (``make pnr``'s synthesis of the whole top) loads bit 0 of the series index
  through gates whose output is the same for either value of the register but unknown while
  it is unknown, so in a four-state simulation started from X (``make gate GATE_START=x``) the
  index stayed unknown, the end of the first power became unknown 80 cycles after reset, and
  with it the shipped profiles' state: the top-level tests' first read of a profile's STATE
  returned X. On that netlist, with only the step counters' flip-flops given a value at time
  0 (every other flip-flop X), ``DecSingleTest`` and ``EncSingleTest`` passed (the harness of
  that run is not part of the repository). The netlist of the changed RTL has not been
  simulated from X.

``ers_prof_gen`` (generator engine, four variable multipliers)
  The ``2*T_MAX+1`` coefficients circulate, lowest degree leading, in a ring of as many
  registers, four of which are multiply stages: stage ``m`` computes
  ``y_i = x_(i-1) + r_m x_i``, the product of the passing polynomial with ``(x + r_m)``. A pass
  of the ring applies four roots; the stages' roots advance by ``alpha^4`` (a constant
  multiplier) at the end of their pass, and a stage whose root index has reached ``n-k`` passes
  the polynomial through. After ``ceil((n-k)/4)`` passes, one more pass writes the coefficients
  from the ring's last register: ``(ceil((n-k)/4)+1) x (2*T_MAX+1)`` cycles, 165 for
  RS(255,239) at ``T_MAX = 16``.

  Reset: the control state (running, first pass, ring position, pass count, field, ``n-k``) and
  the stages' root indices are reset; a root index decides whether its stage applies its root,
  so it is control state, reset to its start value ``m`` and loaded with it again at every
  start. The roots, the ring and the stages' previous inputs are datapath registers: loaded at
  the start or enabled while the ring runs; the first pass feeds the constant polynomial 1 into
  the ring, so no value from before the start reaches a written coefficient. Without the
  reset of the root index, the synthesized netlist loads it through gates whose output is the
  same for either value of the register but unknown while it is unknown, so in a four-state
  simulation started from X the index, and with it every coefficient, stayed unknown; with the
  reset, the generator engine of the boot configuration synthesized on its own by the flow's
  synthesis (``make synth CONFIG=boot UNIT=ers_prof_gen``) and simulated in Icarus from X
  (every flip-flop unknown, reset, one start of RS(255,247)) writes all nine coefficients
  known and equal to those of ``prod_{j<8} (x - alpha^j)`` computed with galois (before the
  change: all nine unknown). The harness of that run is not part of the repository.

Each stage of both engines holds one variable GF multiply and at most an XOR and a select.
Measured in a unit-level simulation (Verilator; the harness is not part of the repository): both
shipped profiles valid 604 cycles after reset (enterprise) and 508 cycles (boot); at
``T_MAX = 16`` one commit takes 292 cycles where the constant engine sets the pace (``n-k`` from
2 to 24 measured) and 317 cycles for ``n-k = 32``, where the generator engine does; 244 cycles
at ``T_MAX = 4``; two commits back to back 620 cycles. The same harness compared every
constant of the shipped profiles and of shortened, punctured profiles with ``fcr`` up to 1023 in
both fields against values computed in Python with galois from the formulas above, and used them
as the datapath does (input scales, Chien start offsets, Forney factors with the high-order
evaluator) to recover the error values of a codeword with errors and erasures.

Wide configuration (P = 32)
---------------------------

Both engines scale by their parameters alone. At ``P = 32`` and ``T_MAX = 16``: the pad ``z =
(-n) mod 32`` is the low five bits of ``-n`` (the interface's 5-bit ``pad``), ``beats = (n+z)/32``
is at most 32, the table index is 6 bits wide (``max(P, 2*T_MAX+1) = 33`` entries), the lane
series ``syn_scale0`` and ``forney0`` take 31 multiplies each after their first power, and the
exponent ``P = 32`` of ``syn_step`` and ``forney_step`` fits the 11-bit exponent register. The
tables hold ``(2P + 2(2*T_MAX+1) + 3) x 10 = 1,330`` bits of symbols a profile (10,640 for eight
profiles) and 70 bits of counts; they stay registers, since every datapath unit reads its
profile's entries in parallel. The debug window (``ers_dbg_pconst``, register map "Debug
window") places ``SYN_SCALE0`` and ``FORNEY0`` at 32 words each, so ``P = 32`` fills them.

Measured at ``P = 32`` in a unit-level simulation (Verilator; the harness, a flat-port wrapper of
``ers_prof`` and ``ers_dbg_pconst`` driven from Python, is not part of the repository; bound
checker on): the shipped profiles are valid 669 cycles after reset; one commit takes 332 cycles
to ``PS_VALID`` for each of six profiles with ``n-k`` from 10 to 32 (the constant engine sets
the pace; its two lane series are 16 elements longer than at ``P = 16``). Every
constant of the two shipped profiles and of the six committed ones (both fields, ``n`` from 17
to 1023, ``fcr`` up to 1023, ``p`` up to 31) equals the value computed in Python from the
formulas of "Constants" (the verification model's field arithmetic); the debug window returned
every constant of four of them (32 lanes of ``SYN_SCALE0`` and ``FORNEY0``, 33 coefficients of
``CHIEN_OFF`` and ``GEN``) and no hit on the unlisted offsets tried (``0x028``, ``0x284``,
``0x384``).

Timing at ``P = 32``: the stock flow's synthesis of the unit through a flat-port wrapper (``make
synth CONFIG=wide UNIT=ers_prof`` stops at elaboration, see "Parameters"), timed as ``make sta``
then timed a unit (2.0 ns, 30% of the period outside each port): setup met at the slow corner, worst
slack +564 ps (a register write from the bus address to a profile field), hold met at both
corners. 46,965 cells, 12,182 flip-flops, 7,549 um^2 before placement; the same wrapper and
flow in the enterprise configuration give 37,779 cells and 9,630 flip-flops (the growth is the
tables' 16 more lanes of ``syn_scale0`` and ``forney0``).

Parameters
----------

``P`` (power of two, 2 to 32), ``T_MAX`` (2 to 31), ``N_PROFILES`` (2 to 8), checked at
elaboration, and that ``prof`` carries the same three: a unit elaborated on its own takes its
interface port at the interface's default parameters (the enterprise ones), whose tables would
silently drop the wide configuration's lanes 16 to 31, so it stops at elaboration instead.

Hazards
-------

* Commits queue: a profile committed while the engines serve another stays ``PS_COMPUTING``
  (pending) and is served next in index order.
* The field check of a commit is registered in the access's first cycle; the fields cannot
  change before the second, since the bus carries one access at a time.
* The generator engine takes the field from the profile's registers, which cannot change while
  the profile is computing.

Resources
---------

Per profile: the fields, state, use count and the constant tables
(``(2P + 2(2*T_MAX+1) + 3) x 10`` bits of symbols and 70 bits of counts); the constant engine
(one multiplier, eleven symbol registers), the generator engine (four multipliers, ``2*T_MAX+1``
ring registers). Scratch synthesis of the enterprise configuration: about 9,600 flip-flops and
15,000 cells, nearly all of them the table.

Verification
------------

The bound checker ``ers_prof_chk`` checks the bus answer (one-cycle ``ack``; ``err_locked``
only with an erroring ``ack``, ``err_bad`` only with an ``ack`` without error), the lock (no
release below zero, no overflow, acquire of a valid profile only, a profile in use is valid) and
that a valid profile's fields and every one of its constants do not change.
