Rebuild unit (ers_rbd)
======================

Function
--------

The rebuild unit sits beside the erasure unit, in front of the solver bank ("Rebuild path" in
the architecture chapter). It takes two streams in the same codeword order: the plain
syndromes of every decode-path codeword with its erasure count (``syn``, from the syndrome
computer through a fork with the erasure unit) and the erasure unit's output (``in``). Every
``in`` transfer leaves as exactly one transfer to the solver bank, through one register stage.

A rebuild codeword (``ctx.rebuild`` = 1) of the job whose constants are held goes through the
value array from its syndromes, which gives its ``e`` values and its ``n-k-e`` spare errata
syndromes. Its verdict:

* rebuilt, when it is eligible (not discarded, the job's list good, erasure count the job's
  ``e``; a count above ``n-k`` is never the job's) and the spare errata syndromes
  ``Q_0..Q_(n-k-e-1)`` are all zero: its ``e`` values go to the codeword buffer as errata rows
  (only the rows that hold a listed or punctured position, ascending) with one decision
  (``ok``, ``UNC_NONE``, ``n_err`` 0, ``n_era`` = e, ``rbd``, ``unchecked`` when ``e = n-k``;
  with ``e = 0`` one all-zero row 0 with ``last``), and its ``in`` transfer leaves as a skip
  token (``skip`` = 1, the rest of the payload unchanged);
* otherwise (a codeword of a bad list, discarded, another erasure count, or a spare syndrome
  not zero: fallback): its ``in`` transfer leaves unchanged, and the solver bank and the Chien
  search decide it.

A codeword that is not a rebuild codeword leaves unchanged; its syndromes are dropped. The
verdicts wait in a queue for the ``in`` transfers, which the erasure unit gives later, so the
errata rows and the decision of a rebuilt codeword do not wait for the erasure unit's pass: it
lies only on the path of the fallback codewords.

Reconstruction from the plain syndromes. For the job's positions ``i_j`` (the punctured
positions ``0..p-1`` and the listed entries), ``X_j = alpha^(i_j)``, the erasure locator
``Gamma(x) = prod_k (1 + X_k x)`` (a job constant) and ``g_j(x) = Gamma(x) / (1 + X_j x)``
(degree ``e-1``), the syndromes ``S_s = sum_k Y_k X_k^(fcr+s)`` of a codeword whose only
errata are the values ``Y_k`` at the positions give

``sum_t g_(j,t) S_(e-1-t) = Y_j X_j^(fcr+e-1) D_j``, ``D_j = g_j(X_j^-1) = prod_(k != j)
(1 + X_k X_j^-1)``,

since ``g_j(X_k^-1) = 0`` for ``k != j``. So ``e_j = c_j * sum_(u<e) w_j(u) S_u`` with the
coefficient row ``w_j(u) = g_(j,e-1-u)`` and ``c_j = X_j^-(fcr+e-1) / D_j``: a product of the
per-job ``e x e`` matrix ``c_j w_j(u)`` with ``S_0..S_(e-1)``, the scale ``c_j`` applied last.
The spare check is ``Q_i = sum_(u<=e) Gamma_(e-u) S_(i+u) = 0`` for ``i < n-k-e``
(coefficient ``e+i`` of ``S(x) Gamma(x)``, the erasure unit's ``Q``), one shared coefficient
row ``gr(u) = Gamma_(e-u)``. A list is bad with an entry out of range (``p <= i <= n-1`` and
bits 15:10 zero), more than ``n-k`` positions, or a repeated position (``D_j = 0``); the unit
then pulses ``jobfail`` (``CPL_BAD_LIST``, the job's slot) once, before its constants become
ready and so before it takes any codeword of the job; those codewords leave unchanged (the job
table discards them).

Files: ``rtl/rbd/ers_rbd.sv`` (top), ``ers_rbd_const.sv`` (constants engine),
``ers_rbd_pos.sv`` (position converter), ``ers_rbd_mac.sv`` (value array),
``ers_rbd_rows.sv`` (errata rows and decision), ``ers_rbd_pkg.sv`` (squaring and
constant-multiplier helpers). Compile order: the package after ``ers_pkg``, then the
submodules, then ``ers_rbd.sv``. Checkers: ``dv/sva/ers_rbd_chk.sv``, bound with the protocol
checkers of the list input and the three outputs by ``dv/sva/ers_rbd_bind.sv``.

Interfaces
----------

==========  ==================  ==============================================================
port        interface           use
==========  ==================  ==============================================================
prof        ers_prof_if.user    ``cfg[prof]`` (field, n, fcr, punct), ``nk``, ``pad``, sampled
                                when a job's first list transfer is offered
plist       ers_plist_if.dst    position lists, one per rebuild job, in dispatch order
syn         ers_synd_if.dst     syndrome computer output (through the syndrome fork):
                                ``synd`` (S), ``n_era`` (erased lanes), ``ctx``
in          ers_kes_if.dst      erasure unit output: ``tsyn`` (Q), ``gamma``, ``n_era``,
                                ``overflow``, ``ctx``; passed on, not used
kes         ers_kes_if.src      to the solver bank: the codeword unchanged or as a skip token
errata      ers_errata_if.src   rows of rebuilt codewords (``ctx`` is the codeword's, with its
                                buffer slot)
dec         ers_dec_if.src      decisions of rebuilt codewords
jobfail     ers_jobfail_if.src  bad list
==========  ==================  ==============================================================

The erasure count ``n_era`` of ``ers_synd_if`` is the syndrome computer's: the lanes with
``era`` and ``lane_vld`` of the codeword (the lanes the erasure unit counts), a population
count per beat in its first stage and a saturating sum in its second, in the result register
beside the syndromes. The syndrome fork in ``ers_top`` (``ers_fork``, two branches) gives the
syndromes to the erasure unit and to this unit; both readies are registers.

Parameters: ``P`` (a power of two, 2..512), ``T_MAX`` (the array has ``2*T_MAX`` lanes),
``N_PROFILES``, ``NL`` (list entries per transfer, at least 1), all checked at elaboration. The
top level sets ``NL`` to ``AXI_DW/16``: 8 in enterprise, 2 in boot, 16 in wide. At ``P = 32``
a slot has ``1024/P = 32`` rows (5-bit row indices and lanes), the row mask 32 bits.

Structure
---------

::

  plist --> [const: job parameters, punctured positions] --> [pos: 5 stages, NL entries,
               X and X^-1 by constant multipliers] --> lane registers (X, X^-1, row, lane,
               row mask) --> chain (D_j, Gamma) / power / Fermat + division / final, row list
                                        (shared multipliers) --> w rows, gr, c_j, masks
                                                              |
  syn --> [skid; spacing] --> [mac: S shift register, 4 terms/cycle per lane, c_j * acc;
                                spare check] --> [rows: row list, one row a cycle; decision]
                                      |                              --> errata, dec
                                      v verdict queue (8)
  in  --> [skid; waits for its verdict] --> kes register --> kes

Constants engine (``ers_rbd_const``, ``ers_rbd_pos``). When a job's first list transfer is
offered, the engine latches the job's parameters (slot, field, n, p, n+z-1, n-k, fcr) and
first feeds the ``p`` punctured positions, ``NL`` a cycle, then takes the list transfers. The
converter computes ``alpha^i`` and ``alpha^-i`` by square-and-multiply over the 10 bits of
``i`` with the constants ``alpha^(+-2^b)`` of each field (two constant multipliers per chain
and stage, five stages), with the range flag and the offset ``n+z-1-i`` (row = offset / P,
lane = offset mod P, P a power of two). Entries are compacted into lanes by their prefix
count. Then, with all lanes written:

* chain: two factors a cycle. A pair ``X_a``, ``X_b`` (``a = 0, 2, ..``, ``X_b = 0`` past
  the last position) is selected into a register, then ``s1 = X_a + X_b`` and
  ``s2 = X_a X_b`` (one multiplier for all lanes) into the next, so that
  ``(1 + X_a x)(1 + X_b x) = 1 + s1 x + s2 x^2``. Lane j forms the factor
  ``1 + s1 y + s2 y^2``, ``y = X_j^-1`` (multipliers 0 and 3, ``y^2`` by the squaring
  network; for ``j = a`` the factor ``1 + X_b y``, for ``j = b`` ``1 + X_a y``), and multiplies
  it into ``D_j`` (multiplier 1) one stage later; in the factor's cycle lane q updates
  ``Gamma_(q+1) = Gamma_(q+1) + s1 Gamma_q + s2 Gamma_(q-1)`` (multipliers 2 and C;
  ``Gamma_0 = 1``), so that ``Gamma`` is complete with the last pair;
* Fermat: ``D_j^(2^m-2)`` as a square (no multiply) then ``m-2`` steps ``r = r * s^2``
  (multiplier 1); in its first cycle ``D_j`` is final, so a repeated position (``D_j = 0``)
  is known and ``jobfail`` is pulsed;
* power, alongside the Fermat steps: ``(X_j^-1)^(fcr+e-1)`` right to left over the exponent
  bits (multiplier C, the base squared by the squaring network each step);
* division, alongside: ``ceil(e/2)`` steps from the cycle the chain is done; step s fetches
  ``Gamma_s`` and ``Gamma_(e-s)`` (two registered broadcasts, multiplexers over the locator
  lanes), and in the next cycle lane j forms ``g_s = Gamma_s + X_j g_(s-1)`` (multiplier 0)
  and ``g_(e-1-s) = X_j^-1 (Gamma_(e-s) + g_(e-s))`` (multiplier 3), written into
  ``w_j(e-1-s)`` and ``w_j(s)``; the broadcasts also fill ``gr(s)`` and ``gr(e-s)``, and the
  first step the middle entry ``gr(floor(e/2))``. The two ends meet in the middle, where for
  an odd e both write the same value;
* final: ``c_j = power * D_j^-1`` (multiplier C) once power, Fermat and the row list are done
  and the last division step is in the lanes;
* row list: alongside the chain, the row mask is walked by lowest set bit (a log-depth prefix
  OR) one row a cycle; each row's rank is written into the positions of that row.

The constants stay until the job's last codeword (``ctx.last_cw``) has been loaded and the
value array is empty (release); only then does the engine take the next job's list
(``plist.ready``). Every rebuild job sends one list before its codewords, in dispatch order,
so a rebuild codeword waiting for its job's constants never blocks the list it needs.

Value array (``ers_rbd_mac``). ``2*T_MAX`` lanes of five variable multipliers
(``ers_pkg::gf_mul``, dual field), all five shared with the constants engine by an operand
multiplexer. A rebuild codeword loads ``S`` into a shift register of ``2*T_MAX+3`` entries;
each step r the four step multipliers of every lane add four terms into the lane's
accumulator (a five-input XOR) and the register shifts down by four:

* value lane j (``j < e``): ``w_j(4r+a) * S_(4r+a)``, ``a = 0..3`` (register entries 0..3);
* check lane q, spare syndrome ``i = 2*T_MAX-1-q < n-k-e`` (the top lanes):
  ``gr(4r+a) * S_(i+4r+a)`` (entries ``i..i+3``, fixed wiring);
* terms past ``e`` (value lanes) or ``e+1`` (check lanes) are masked to zero; the coefficient
  quad of step r is selected by the step counter (a register).

``R = max(1, ceil(e/4))`` steps when ``e = n-k`` (no check lane), ``ceil((e+1)/4)`` otherwise.
Then multiplier C gives ``e_j = c_j * acc`` and the spare check is an OR over the check lanes;
C is separate from the step multipliers, so the next codeword's steps start while the result
is formed (initiation interval ``R``).

Verdicts. A codeword's verdict is queued when its result leaves the array (rebuilt: into the
row emitter as well); for a job with no spare check (``e = n-k``) it is queued at the load,
from the eligibility alone (every codeword in the array is of the held job, so the queue keeps
stream order either way). The queue holds 8 verdicts (``ers_fifo``); the ``in`` candidate of a
rebuild codeword waits for the head verdict, which it may take in the cycle it is pushed into
the empty queue.

Rows (``ers_rbd_rows``). Takes the values with a copy of the job's row list, ranks and lanes
(the next job's constants may be computed meanwhile), and sends row ``rl[k]``,
``k = 0..nrows-1``, one a cycle: lane l of the row is the value of the position with rank k
and lane l. The decision is offered when the values are taken. The emitter takes the next
codeword's values in the cycle its last row goes into the output register, when the decision
has been taken or is taken in that cycle, so the rows of back-to-back codewords follow one
another with no gap.

Rebuild codewords of one job all have the same ``R`` and the same rows, so the unit loads one
every ``max(R, nrows)`` cycles, and ``syn.ready`` (a register) is low until that spacing is
over: a codeword's syndromes are taken only when the array can load them, and its first row
follows the ``syn`` handshake after a fixed ``R+3`` cycles. A decode codeword's syndromes
behind a rebuild codeword wait at most that spacing, which is within the ``B`` beats between
codewords of the decode stream.

Latency and throughput
----------------------

=======================================  ===================================================
path                                     cycles
=======================================  ===================================================
in handshake to kes.valid                1 (every codeword whose verdict is queued)
syn handshake to first errata row valid  ``R+3`` (rebuilt codeword)
syn handshake to decision valid          ``R+2``
syn handshake to verdict                 ``R+1``; 0 when ``e = n-k``
rebuild codewords, initiation interval   ``max(R, nrows)``, nrows = rows holding a
                                         position (``max(ceil(e/4), rows)``)
other codewords                          one a cycle on either input
first list transfer taken                ``1+ceil(p/NL)`` cycles after it is offered
last list transfer to jobfail            ``ceil(e/2)+10`` (measured: 18 for e = 16, 26 for
                                         e = 32)
last list transfer to constants ready    ``ceil(e/2)+9+max(m, ceil(e/2), L+1)``, L the bit
                                         length of fcr+e-1; 7 for e = 0 (measured: 25 for
                                         e = 16 in GF(2^8), 26 for e = 14 in GF(2^10), 41
                                         for e = 32)
=======================================  ===================================================

Measured in the unit bench (``RbdPerfTest``, no stalls, random positions; the bench offers a
codeword's ``in`` transfer the cycle after its ``syn`` transfer, and counts from the ``in``
handshake, one cycle after the ``syn`` handshake of an isolated codeword), enterprise
(``unit_rbd_enterprise``): RS(255,239), e = 16 (R = 4): first row 6 cycles after the in
handshake of an isolated codeword, decision 5, skip token 1; initiation interval 11 with 11
rows; RS(255,223), e = 32 (R = 8): first row 10, interval 15 with 15 rows; RS(528,514) in
GF(2^10), e = 14 (R = 4): first row 6, interval 10 with 10 rows; RS(255,223), e = 17 (R = 5,
spare check): first row 7, interval 12; e = 1: first row 3, interval 1 to 2 (budget 2). Back
to back the first row follows each in handshake after the isolated figure. Boot
(``unit_rbd_boot``): RS(255,247) and RS(528,520), e = 8 (R = 2): first row 4, intervals 7 and
8 with 7 and 8 rows. Wide (``unit_rbd_wide``, ``P = 32``, ``NL = 16``): RS(255,239), e = 16:
first row 6, interval 7 with 7 rows; RS(255,223), e = 32: first row 10, interval 8 with 8 rows
(the 8 beats of the codeword, 31.9 input bytes per cycle at the unit); RS(528,514), e = 14:
first row 6, interval 11 with 11 rows (17 beats). Every figure of the bench is within its
budget in the three configurations (``RbdPerfTest`` passes), and the interval is at most the
codeword's beats ``B`` in each.

At the top level (``top_enterprise_perf``, memory read latency 2): ``RbdPerfTest``,
RS(255,239) with 16 erased positions, last R to first W 26 to 30 cycles over the 64-codeword job
and 29 for an isolated one-codeword job (target 32), 15.53 input bytes per cycle (target 14);
``RbdPerf223Test``, RS(255,223) with 32, 15.48; ``RbdPerfGf10Test``, RS(528,514) with 14,
16.0. The isolated codeword waits for its job's constants (its first row some 7 cycles after
them); the codewords of the long job are held by the read pacing, whose limit is three
codewords for a rebuild job (data mover chapter, "Read pacing"), because the write port carries
the status records beside the data and is slower than the R port. ``top_enterprise_rebuild``:
9 passed, ``top_boot_rebuild``: 9 passed; ``DecPerfTest`` (the hard path): worst of 64, best
of 64 and isolated 41, 39 and 40 cycles, as before; ``top_enterprise_decode``: 9 passed.
``top_wide_perf`` (10 passed; the syndrome fork and the erasure count are on every decode
codeword's path) gives the wide figures of the README unchanged (31.45, 31.32 and 28.04 input
bytes per cycle, latency 37 isolated and 44, 46 and 48 worst of 64 at read latencies 2, 64 and
128).

Multipliers: ``5 * 2*T_MAX + 1`` variable GF multipliers (161 in the enterprise and wide
configurations, 41 in boot): five per lane in the value array, all shared with the constants engine,
and the chain's pair product. Constant multipliers: ``2 * 10`` per list entry of the converter and
field (``40*NL``: 320 enterprise, 80 boot, 640 wide), plus the squaring networks (linear XOR
networks) of the lanes.

Flip-flops (counted from the RTL's declarations, not from a synthesis): the coefficient rows
``w`` are ``(2*T_MAX)^2 * 10`` bits (10,240 in enterprise and wide, 640 in boot), the largest
part; the lane constants and engine registers (X, X^-1, D, factor, power and base, c_j,
Gamma, the two division registers, row, lane, rank) about ``2*T_MAX * 115`` bits (3,700 in
enterprise), ``gr`` ``2*T_MAX * 10``; the converter's five stages ``5 * NL * 48`` bits (1,920
in enterprise); the row list about ``3 * 1024/P`` bits plus the row indices; the array
(syndrome shift register, accumulators) about ``2*T_MAX * 21`` bits; the row emitter's copy
and its output registers about 1,100 bits in enterprise; the two input skid entries and the
kes register about 1,750 bits in enterprise (the ``in`` payload twice, the syndromes once).
About 21,000 bits in enterprise and wide and 4,000 in boot. The matrix costs
``(2*T_MAX)^2 * 10`` bits against ``4 * 2*T_MAX * 10`` for the four per-lane powers of
``X_j^-1`` of a Horner evaluation of the errata evaluator; it takes the erasure unit's
``ceil(e/2)+1`` cycles off the rebuilt path and needs no multiply for the evaluator itself.

Handshakes and hazards
----------------------

``syn.ready`` is a register: the syndrome skid entry free and the spacing counter at zero in
the next cycle. A ``syn`` candidate (the skid entry's codeword, else the one offered) that is
not a rebuild codeword is dropped at once; a rebuild codeword is loaded when the constants of
its job are ready (``ctx.slot`` equal to the job's, no release pending), the array can load,
the spacing is over and, for a job with no spare check, the verdict queue has room.

``in.ready`` is a register (the ``in`` skid entry free). The ``in`` candidate moves into the
kes register when kes is free (``!kes.valid || kes.ready``) and, for a rebuild codeword, the
head verdict is there; it depends on ``in.ctx``, the verdict queue and registers only (not on
``tsyn``). A rebuild codeword's ``in`` transfer meets its own verdict because both streams
carry the same codewords in the same order (asserted in the checker with the contexts).

The verdict queue may run ahead of the ``in`` stream: the syndromes reach this unit no later
than a codeword after the erasure unit took them (the fork), and the erasure unit holds a few
codewords between its syndrome input and its output (syndrome buffer, engine, output
register), plus the ``in`` skid entry. When the queue is full the array's results (or, without
spare check, the loads) wait; the ``in`` transfers of the queued codewords need nothing from
this side, so that wait always ends.

A result of the value array that cannot leave (row emitter busy for a rebuilt one, or the queue
full) stalls the steps (they share the accumulator), so no codeword is loaded over a waiting
result; a result taken in a cycle frees the array for a load in that cycle. The row emitter is
free again the cycle after its last row entered the output register and its decision was
taken. ``errata``, ``dec`` and ``kes`` are output registers.

Order at the codeword buffer: the errata rows and the decision of a rebuilt codeword reach the
buffer before the erasure unit's output of that codeword reaches this unit, and ahead of the
Chien search's results of earlier codewords; the buffer takes both by slot (specification,
"Rebuild path"), and a rebuilt codeword's rows still come after its syndromes, so after the
fork gave the buffer's fill every beat of the codeword but the last.

Stage contents: the converter two constant multipliers per chain and stage; the chain's pair a
multiplexer stage, then one multiply (``s2``); the lane factor a multiplexer, two multiplies in
parallel and a three-input XOR, then the ``D_j`` multiply; the locator build two multiplies in
parallel and a three-input XOR; Fermat a squaring network and a multiply; the division a two-input
XOR and one multiply per end (the ``Gamma`` broadcasts are registers); the final cycle one
multiply; the array step an operand multiplexer (quad select by a register, the lane kind a job
constant), one multiply (four in parallel) and a five-input XOR; the result a multiply into the row
emitter's register, and the spare check an OR over ``2*T_MAX`` ten-bit values into the verdict; the
row emitter a 5-bit rank compare and an OR over ``2*T_MAX`` values per lane.
