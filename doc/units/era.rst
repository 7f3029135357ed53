Erasure unit (ers_era)
======================

Function
--------

The erasure unit prepares the solver input of every decode codeword: it captures the positions
of the erased symbols from the decode stream, builds the erasure locator
``Gamma(x) = prod (1 - X_j x)`` over the erasure locators ``X_j = alpha^i``, and forms the
errata syndromes ``Q_i`` = coefficient ``e+i`` of the full product ``S(x) Gamma(x)``,
``i < n-k``, once the syndromes have arrived (the
erasure decoding of "VLSI Architectures for Forward Error-Control Decoders: RS Decoder
Architectures", section "Advanced RS Decoders: Soft-Decision Decoders": the decoder's
initialization is modified by the erasures). Q holds the Forney syndromes (coefficients
``e..n-k-1``) and the next ``e`` coefficients of the product, which the solver needs for the
errata evaluator; with them the solver's array gives locator and evaluator after ``(n-k)-e``
iterations for every e. With no erasure it forwards ``S`` in one cycle (``Q = S``,
``Gamma = 1``). More than ``n-k`` erasures is an erasure overflow: ``overflow`` is
set and the solver passes the codeword through as uncorrectable.

Files: ``rtl/era/ers_era.sv`` (top), ``ers_era_cap.sv`` (capture), ``ers_era_rb.sv`` (root
buffer), ``ers_era_bld.sv`` (locator build), ``ers_era_mod.sv`` (errata syndromes and output),
``ers_era_pkg.sv`` (the two codeword summaries). Compile order: the package after ``ers_pkg``,
then the submodules, then ``ers_era.sv``. Checkers: ``dv/sva/ers_era_chk.sv``, bound with the
protocol checker of the output by ``dv/sva/ers_era_bind.sv``.

Interfaces
----------

==========  =================  ===============================================================
port        interface          use
==========  =================  ===============================================================
in          ers_sym_if.dst     decode stream: ``era``, ``lane_vld``, ``sof``, ``eof``, ``ctx``
                               (``sym`` is not used)
synd        ers_synd_if.dst    syndromes of the codeword, in codeword order
prof        ers_prof_if.user   ``cfg[ctx.prof].field``, ``nk``, ``pos_top`` (= alpha^(n+z-1)),
                               sampled with each beat
out         ers_kes_if.src     ``tsyn`` (Q, zero at and above n-k), ``gamma`` (degree e,
                               ``gamma[0] = 1``), ``n_era`` = e, ``overflow``, ``ctx``
==========  =================  ===============================================================

At the top level the decode stream reaches this unit, the syndrome computer and the codeword
buffer through an eager fork, so a codeword's syndromes may arrive before this unit has taken
its last beat (when ``in.ready`` was low); they wait in the syndrome buffer until the codeword's
summary is queued. Nothing depends on the branches moving in lockstep.

Structure
---------

::

  in --> [cap C0: lane locators, prefix counts] --> [C1: capacity cut, buffer entries]
           --> [C2: bank write] --> root buffer (RB_ROWS x P entries, flops)
                  |                               |
                  | summary queue (Q)             | build queue (Q)
                  v                               v
  synd --> [syndrome buffer] --> [mod engine] <-- [bld: reader, T1, T2 pair terms, build,
                                      |             Gamma hold register]
                                      v
                                [output register] --> out

Capture (``ers_era_cap``)
-------------------------

* C0, the input cycle: the locator of lane 0 is ``xb = pos_top`` on the first beat and
  ``xb * alpha^(-P)`` after each beat; lane ``l`` has ``X_l = xb * alpha^(-l)``. These are
  fixed powers of alpha (constant multipliers per field, selected by the field); there is no
  variable multiplier in the capture. An erased lane is ``era & lane_vld`` (the punctured
  placeholders are flagged erasures by the packer). A parallel prefix of ``log2(P)`` adder
  levels gives each erased lane its rank and the beat's count.
* C1: the capacity cut keeps at most ``n-k`` positions per codeword (the rest can only mean
  overflow); the erasure count runs on, saturating at 63, for ``n_era`` and ``overflow``. Each
  kept lane gets its root buffer entry, write pointer plus rank, wrapped at ``NRB`` by a compare
  and subtract. On the last beat the codeword summary (stored count ``min(e, n-k)``, ``e``,
  ``overflow``, field, ``n-k``) is pushed into the summary queue for the errata-syndrome stage.
* C2: the root buffer is ``P`` banks (entry ``e`` in bank ``e mod P``, row ``e div P``, with
  P a power of two); the up to ``P`` positions of one beat are consecutive entries, so each bank
  takes at most one, selected by a ``P x P`` one-hot match. On the last beat of a codeword with
  stored positions its summary (count, field) is pushed into the build queue.

``NRB = RB_ROWS * P`` with ``RB_ROWS = ceil(4*T_MAX/P) + 1`` holds two codewords' worth of
positions plus one beat: 80 entries at the enterprise set, 20 at boot, 96 (three rows of 32
banks) at wide. Nothing in the capture assumes P <= 16: the prefix count has ``log2(P)``
levels (five at P = 32, counts of six bits), the bank match is ``P x P`` (32 x 32), the lane
constants are ``alpha^(-l)``, ``l <= P``, per field, and the entry index wraps at ``NRB``
(not a power of two) by compare and subtract. At P = 32 a beat can carry more erasures than
n-k of the shortest codes; the capacity cut of C1 applies per beat as at P = 16.

Locator build (``ers_era_bld``)
-------------------------------

* Reader: two entries a cycle (``ROOTS_PER_CYCLE = R = 2``) from the first written entry of a
  codeword on, while its capture is still running; only full groups of R until the codeword's
  summary is in the build queue, then the remainder, the last group marked. If the reader has
  already taken every entry when the summary arrives, it issues an empty last group.
* T1: the group's two locators ``Xa``, ``Xb`` (``Xb = 0`` for a single one).
* T2: ``s1 = Xa + Xb``, ``s2 = Xa Xb`` (one variable multiplier).
* Build: the reversed locator ``Gamma_rev(x) = x^e Gamma(1/x) = prod (x + X_j)`` (coefficient
  ``m`` is ``Gamma_(e-m)``), the order in which the errata-syndrome engine reads it:
  ``G <- G (x^2 + s1 x + s2)``, coefficient ``m`` is ``g_(m-2) + s1 g_(m-1) + s2 g_m``: two
  variable multipliers and a three-input XOR per coefficient (``2*T_MAX+1`` coefficients); the
  first group of a codeword starts from ``G = 1``, an empty last group leaves G as it is. A
  single last locator (odd count) multiplies by ``x^2 + Xa x = x (x + Xa)``, so for an odd count
  ``G = x Gamma_rev``.
* Hold register: a finished G moves into it as ``Gamma_rev`` (shifted down by one cell for an
  odd count: a multiplexer on the build register or on the last group's value) in the cycle of
  its last group if it is free or freed in that cycle, else it waits in the build register and
  the build stalls. The hold register (``Gamma_rev_0..Gamma_rev_(2t-1)``; ``Gamma_rev_e = 1``)
  is read by the errata-syndrome engine and the output register and released when the engine's
  result moves to the output register. So the build of codeword N+1 runs while codeword N's
  errata syndromes are formed.

Errata syndromes and output (``ers_era_mod``)
---------------------------------------------

* Syndrome buffer: one codeword's syndromes; ``synd.ready`` is "buffer empty" (a register).
* Engine: ``Q_i = sum_d Gamma_rev_d S_(i+d)``, ``d = 0..e`` (``S_j = 0`` at and above n-k), in
  ``G = ceil(min(e, n-k)/2)`` cycles, two coefficients a cycle, ``x^-1`` a shift down by one
  symbol. First cycle ``Q = Gamma_rev_0 S + Gamma_rev_1 x^-1 S`` and ``Sd = x^-2 S`` from the
  syndrome buffer and the hold register; cycle ``c``:
  ``Q = Q + Gamma_rev_(2c) Sd + Gamma_rev_(2c+1) x^-1 Sd``, ``Sd = x^-2 Sd``, with the two
  coefficients prefetched one cycle ahead (a register, so the coefficient multiplexer is not in
  front of the multipliers). For an even count the last cycle also adds
  ``Gamma_rev_e x^-e S = x^-2 Sd`` (``Gamma_rev_e = 1``: an AND-gated operand, no multiplier).
  Two variable multipliers and a four-input XOR per coefficient. In the last cycle the
  coefficients at and above ``n-k`` are cleared. The next codeword starts in the following
  cycle. The operand selects follow the engine's state register (idle: buffer and hold
  register; running: the engine registers), so the start decision (queue, buffer and hold
  register occupancy) drives only enables.
* Bypass: a codeword with no stored position goes from the syndrome input (or the buffer)
  straight into the output register, with ``Gamma = 1``, when the engine is idle, so it never
  overtakes an older codeword.
* Output register: loaded from the engine's last cycle (or from the engine's held result when
  the output was busy) or from the bypass, when it is free or read in that cycle. ``gamma`` is
  ``Gamma`` in the normal order, ``Gamma_j = Gamma_rev_(e-j)``: the hold register reversed
  (wiring) and shifted down by ``2t-e`` symbols (a 6-level multiplexer shifter from registers,
  no multiplier), ``Gamma_0 = 1``.

On overflow the first ``n-k`` positions are built and used; ``tsyn`` and ``gamma`` then have no
meaning and ``n_era`` holds the saturated count (above ``n-k``).

Latency
-------

Counted from the cycle of the codeword's last beat handshake (cycle c), with the syndromes
arriving in cycle c+2 (the syndrome computer's latency) and the unit holding no older codeword:

=====================  ====================================================================
codeword               first cycle of ``out.valid``
=====================  ====================================================================
e = 0                  c+3: one cycle after the syndrome handshake
e > 0 (and overflow)   c+5+r+G, ``G = ceil(min(e, n-k)/2)``; ``r >= 1`` is such that the
                       last group is read in cycle c+2+r (``r = 1`` when the reader has
                       caught up; larger when many erasures lie in the last beats)
=====================  ====================================================================

Cycle by cycle for e > 0 with r = 1: C1 in c+1, C2 writes in c+2, the last group is read in
c+3, pair terms in c+4, Gamma built at the end of c+5 into the hold register, engine from c+6 to
c+5+G, ``out.valid`` at c+6+G. RS(255,239) with e = 16: 14 cycles after the last beat.

A codeword behind an older one waits for it: the results leave in codeword order. In a mixed
stream an e = 0 codeword can wait several cycles behind an e > 0 codeword (up to 9 cycles after
its syndrome handshake measured in the full-rate test); in hard decoding (e = 0 throughout) the
pass-through is one cycle.

Initiation interval
-------------------

Every stage takes a codeword in at most ``max(B, ceil((n-k)/2))`` cycles (``B`` beats per
codeword) for every e:

* capture: one beat a cycle; ``in.ready`` drops only when the root buffer or a summary queue
  has no room, which happens only when the stages behind it are the bottleneck;
* reader and build: ``ceil(stored/2)`` groups, one a cycle, plus at most one empty group that
  only occurs when the reader was idle;
* engine: ``G`` cycles, the next codeword in the following cycle; bypass: one cycle.

Summary queue depth. Each of the two summary queues holds a codeword from its last beat until
its errata-syndrome start (summary queue) or its last locator group (build queue), about 11
cycles for a codeword with n-k erasures. ``in.ready`` counts queue entries without the pops of
the same cycle (so that it does not wait on the engine's start decision), which releases an
entry one cycle late. At P = 16 the shortest codes of the tables are four beats or more and
four entries suffice; at P = 32, RS(63,50) is two beats, the input runs ahead until the queues
are full, and with four entries the first interval after they filled was measured at 8 cycles
against the bound of 7 (e = n-k = 13; the later intervals 7). With eight entries at P = 32 the
longest interval is 7. The P <= 16 sets keep four entries (a generate-time choice: their logic
is unchanged); the cost at P = 32 is four more entries of each queue (``era_cw_t``, 20 bits,
and ``era_bld_t``, 7 bits) and one more count bit.

Measured (full-rate test, no stalls, syndromes two cycles after the last beat): the longest
interval between consecutive codewords' first beats equalled or stayed below the bound for
every profile of the main tables, for e = p, e = n-k and random e: for example 16 cycles
(bound 16) for RS(255,239) and RS(255,223) at P = 16, 7 (bound 7) for RS(63,50) with e = 13,
15 (bound 15) for RS(160,130) with e = 30, 64 (bound 64) for RS(255,247) at P = 4.

Handshakes and flow control
---------------------------

* ``in.ready`` is a register. The capture keeps a claim (entries written and not read, plus the
  erased lanes of accepted beats not yet written) and accepts a beat only if the claim leaves
  room for one more full beat after it and both summary queues have room for another last beat.
  Releases (lanes cut in C1, entries read by the reader) reduce the claim one cycle late, so
  the claim is never below the occupancy and neither it nor ``in.ready`` waits on the reader's
  stall chain (output ready, hold register release, build stall, read issue). An accepted beat
  never stalls.
* ``synd.ready`` is a register (syndrome buffer empty).
* ``out`` is the output register, stable while ``out.valid`` is high and ``out.ready`` low.
* The reader never reads an unwritten entry: its count of written entries follows the C2 writes
  one cycle late (a write is readable in the next cycle).

Stage contents and timing
-------------------------

Each stage holds at most one variable multiply and a small XOR tree, or constant multipliers and
an XOR tree: C0 the profile multiplexer and the lane constant multipliers, and the prefix count;
T2 one multiplier; the build two parallel multipliers and a three-input XOR per coefficient (the
odd-count shift of the build's last value into the hold register adds a 2:1 multiplexer with a
registered select behind it); the engine two parallel multipliers and a four-input XOR (two
levels, the fourth input AND-gated by a registered flag) per coefficient; the output register's
Gamma shifter multiplexers only. The reader's pointer and count updates are formed for every
group size before the late issue and group-size selects. A generic Yosys mapping to two-input
gates of the earlier version (as for the syndrome computer, on a flat-port wrapper in a scratch
area; not repeated for this version) gave a longest register-to-register path of 23 gates for
both the enterprise and boot sets (the prefix count of the input flags
into the claim adder; the engine's operand select, multiplier and XOR are shorter).

Synthesis and static timing of the unit on its own at the wide set (``make synth CONFIG=wide
UNIT=ers_era``, ASAP7, slow corner, core_clk 2.0 ns with the SDC's input delays; before
placement, ideal clocks), with the summary queues of eight entries:

=====================  =====================================================================
figure                 wide (P = 32, T_MAX = 16)
=====================  =====================================================================
worst setup slack      +552.7 ps, input ``out.ready`` through the output register's release,
                       the hold register's release and the build stall to the reader's
                       written count ``avail``; the 20 worst paths all start at ``out.ready``
                       (into the reader, the hold register and the build queue's pointers)
hold, slow / fast      +50.6 ps / -0.7 ps (the capture's room register, before placement: no
                       clock tree, no hold repair)
cells, area            68,757 cells, 8,724 um^2: errata-syndrome stage 29,104, locator build
                       21,406, capture 11,230, root buffer 960 (96 entries), top 6,057
=====================  =====================================================================

The 32-lane capture (prefix count of five levels, the 32 x 32 bank match, the claim) does not
reach the 20 worst paths; no stage was added, and the latency is that of P = 16.

State
-----

* Control (reset): C1 and C2 valid, write pointer, claim, registered read count, ``in.ready``;
  summary queue pointers and counts (``ers_fifo``); reader pointer, written count, consumed
  count; T1, T2 valid, build-final flag, hold register valid; engine state (``MOD_IDLE``,
  ``MOD_RUN``, ``MOD_HOLD``), last-cycle flag, syndrome buffer valid, output valid.
* Datapath (enables, no reset; each written before it is read): lane locators, ranks, counts,
  root buffer, pair terms, build and hold registers, syndrome buffer, engine registers
  (``tsyn``, ``Sd``, prefetched coefficients, group count, codeword attributes including the
  stored count), output register.

Parameters
----------

``P`` a power of two, at least 2; ``T_MAX >= 1`` with ``2*T_MAX`` at most 62; ``N_PROFILES``
1..8; ``ROOTS_PER_CYCLE`` 2 (the reversed locator build and the errata-syndrome engine are
written for two coefficients a cycle; every shipped configuration uses 2); summary queue depth
``Q`` 4 for P <= 16 and 8 for P = 32 (at least 2, see "Initiation interval"). Checked at
elaboration with ``$fatal``.

Resources
---------

=====================================  ====================  ==========  ======  ======
item                                   count                 enterprise  boot    wide
=====================================  ====================  ==========  ======  ======
variable multipliers: pair term        1                     1           1       1
variable multipliers: locator build    4*T_MAX+1             65          17      65
variable multipliers: engine           4*T_MAX-1             63          15      63
constant matrices per field (C0)       P+1                   17          5       33
root buffer entries (flops)            RB_ROWS*P             80          20      96
summary queue entries (each queue)     Q                     4           4       8
=====================================  ====================  ==========  ======  ======

The flop and gate counts of the earlier modified-syndrome version (3,925 and 48,446 enterprise,
1,227 and 10,143 boot, generic Yosys mapping) have not been taken again for this version: the
build register has one more coefficient, the engine a four-input XOR and the output a symbol
shifter.

Checkers
--------

``ers_era_chk`` asserts: ``in.ready`` and ``synd.ready`` known; the syndromes carry the
codewords in the order of their last beats at the decode input, whichever of the two arrives
first; results leave in syndrome order; claim and written entries within the root buffer, reads
within the written entries; summary queue counts within their depth, no push when full, no pop
when empty; build queue entries with 1..2*T_MAX stored positions and the reader's count within
them; the hold register loaded only when free or freed, released only when full, full while the
engine runs; legal engine state and group count within the codeword's groups; one source into
the output register, only when it is free, held until read; ``gamma[0] = 1``, ``overflow``
exactly when ``n_era > n-k``, and without overflow ``gamma`` of degree ``n_era`` and ``tsyn``
zero at and above ``n-k``. ``ers_chk_vr`` checks the output's valid/ready protocol.

Verification run
----------------

The unit bench ``dv/unit/era`` (written from the specification; expected Gamma exactly and
tsyn = the coefficients ``e..e+(n-k)-1`` of the full product ``S(x) Gamma(x)``, formed by the
bench from the Python model's syndromes and erasure locator with the model's field arithmetic)
passed in both parameter sets: ``unit_era_enterprise`` and ``unit_era_boot``, four tests each
(random erasure patterns over every profile table with random stalls on all three interfaces,
directed edge patterns including exactly n-k and overflow, full rate against the
initiation-interval bound, reset under traffic), with the checkers above bound. Every checked
codeword compares the full-product output, odd and even counts included. Full-rate figures
(enterprise): the longest codeword interval stayed at or below ``max(B, ceil((n-k)/2))`` for
every profile of the main table (16 for RS(255,239) and RS(255,223), 33 for RS(528,514), 64 for
RS(1023,991), 7 for RS(63,50) with e = n-k). The bench offers the syndromes no earlier than two
cycles after the last beat, so the syndromes-before-last-beat order of the eager fork is
exercised only at the top level. At the top level: ``top_boot_traffic`` and
``top_enterprise_traffic`` 9 of 10 each (the one failure is the listed known failure
``MultiQueueTest``, queue arbitration), and the decode bench of erasures, puncturing,
combine-and-decode, GF(2^10) profiles, paired solvers and random profiles
(``top_boot_decode``, ``top_enterprise_decode``) 6 of 6 each. Verilator ``-Wall`` and slang
(``make lint``) report nothing on the enterprise and boot configurations; ``make elab`` reports
no error or warning. Not run: gate-level simulation, formal proofs, ASAP7 synthesis of the
enterprise and boot sets. After the changes below, ``unit_era_enterprise`` and ``unit_era_boot``
were run again: 6 of 6 tests pass in each (their queue depth and checker depth are unchanged).

Wide set (``unit_era_wide``: P = 32, T_MAX = 16, eight profiles, the enterprise profile
tables; ``dv/run.py --only unit_era_wide``): 6 of 6 tests pass with the checkers bound. Full
rate: the longest codeword interval at or below ``max(B, ceil((n-k)/2))`` for every profile of
the main table and every e batch: 8 (bound 8) for RS(255,239), 17 (17) for RS(528,514), 16
(16) for RS(255,223) with e = n-k, 7 (7) for RS(63,50) with e = n-k, 10 (10) for RS(100,80),
15 (15) for RS(160,130), 32 (32) for RS(1023,991); the e = 0 pass-through 1 cycle except behind
an e > 0 codeword (up to 5). Two changes were needed at P = 32: the summary queues of eight
entries ("Initiation interval"; with four the RS(63,50) e = n-k batch measured an interval of
8, intervals 2, 2, 2, 8, 7, 7, 7), and in the checker the order references sized by the queue
depth (``2*Q_DEPTH`` codewords: with eight entries the bench's delayed syndromes left more
than the earlier fixed 8 codewords between last beats and syndromes). The edge test's
middle-beat pattern keeps to positions below n (at P = 32 the middle beat of a one- or two-beat
code is its front pad). Verilator ``-Wall`` on the bench harness at the wide parameters
reports nothing in the unit's files.
