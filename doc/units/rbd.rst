Rebuild unit (ers_rbd)
======================

Function
--------

The rebuild unit sits between the erasure unit and the solver bank ("Rebuild path" in the
architecture chapter). Every decode-path codeword passes it in stream order and leaves as
exactly one transfer to the solver bank, through one register stage:

* not a rebuild codeword (``ctx.rebuild`` = 0), a codeword of a job whose list is bad, a
  discarded one (``ctx.discard``), one with ``overflow`` or an erasure count other than the
  job's ``e``: passed on unchanged;
* a rebuild codeword whose spare errata syndromes ``Q_0..Q_(n-k-e-1)`` are not all zero:
  passed on unchanged (fallback: the solver bank and the Chien search decide it);
* otherwise it is rebuilt: passed on as a skip token (``skip`` = 1, the rest of the payload
  unchanged), and its ``e`` values go to the codeword buffer as errata rows (only the rows
  that hold a listed or punctured position, ascending) with one decision (``ok``,
  ``UNC_NONE``, ``n_err`` 0, ``n_era`` = e, ``rbd``, ``unchecked`` when ``e = n-k``). With
  ``e = 0`` one all-zero row 0 with ``last`` is sent.

Once per rebuild job the unit computes the reconstruction constants from the job's position
list: for the positions ``i_j`` (the punctured positions ``0..p-1`` and the listed entries),
``X_j = alpha^(i_j)``, ``X_j^-1`` to ``X_j^-4``,
``c_j = (X_j^-1)^(fcr+n-k) / D_j`` with ``D_j = prod_{k != j} (1 + X_k X_j^-1)``, and the row
and lane of each position. Per codeword the value of position ``i_j`` is
``e_j = c_j * omega(X_j^-1)`` with ``omega(x) = sum_{m<e} Q_(n-k-e+m) x^m``.

A list is bad with an entry out of range (``p <= i <= n-1`` and bits 15:10 zero), more than
``n-k`` positions, or a repeated position (``D_j = 0``; ``Fermat`` gives ``D_j^-1 = 0`` then,
which is tested). The unit then pulses ``jobfail`` (``CPL_BAD_LIST``, the job's slot) once, in
the cycle its constants become ready, before it takes any codeword of the job; those
codewords are passed on unchanged (the job table discards them).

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
in          ers_kes_if.dst      erasure unit output: ``tsyn`` (Q), ``n_era``, ``overflow``,
                                ``ctx``; ``gamma`` is carried, not used
kes         ers_kes_if.src      to the solver bank: the codeword unchanged or as a skip token
errata      ers_errata_if.src   rows of rebuilt codewords (``ctx`` is the codeword's, with its
                                buffer slot)
dec         ers_dec_if.src      decisions of rebuilt codewords
jobfail     ers_jobfail_if.src  bad list
==========  ==================  ==============================================================

Parameters: ``P`` (a power of two, 2..512), ``T_MAX`` (the array has ``2*T_MAX`` lanes),
``N_PROFILES``, ``NL`` (list entries per transfer, at least 1), all checked at elaboration. The
top level sets ``NL`` to ``AXI_DW/16``: 8 in enterprise, 2 in boot, 16 in wide. At ``P = 32``
a slot has ``1024/P = 32`` rows (5-bit row indices and lanes), the row mask 32 bits.

Structure
---------

::

  plist --> [const: job parameters, punctured positions] --> [pos: 5 stages, NL entries,
               X and X^-1 by constant multipliers] --> lane registers (X, X^-1, row, lane,
               row mask) --> chain / power / Fermat / final, row list   (shared multipliers)
                                                              |
  in --> [decision: constants of the job? spare check] --> kes register --> kes
             |  rebuilt
             v
         [mac: Q aligned, Horner 4 coefficients/cycle, c_j * omega] --> [rows: row list,
              one row a cycle; decision] --> errata, dec

Constants engine (``ers_rbd_const``, ``ers_rbd_pos``). When a job's first list transfer is
offered, the engine latches the job's parameters (slot, field, n, p, n+z-1, n-k, fcr+n-k) and
first feeds the ``p`` punctured positions, ``NL`` a cycle, then takes the list transfers. The
converter computes ``alpha^i`` and ``alpha^-i`` by square-and-multiply over the 10 bits of
``i`` with the constants ``alpha^(+-2^b)`` of each field (two constant multipliers per chain
and stage, five stages), with the range flag and the offset ``n+z-1-i`` (row = offset / P,
lane = offset mod P, P a power of two). Entries are compacted into lanes by their prefix
count. Then, with all lanes written:

* chain: ``X_k`` broadcast one a cycle (``k = 0..e-1``); lane j forms
  ``1 + X_k X_j^-1`` (multiplier A, 1 for ``k = j``) and multiplies it into ``D_j``
  (multiplier B) one stage later;
* power: alongside, ``(X_j^-1)^(fcr+n-k)`` right to left over the exponent bits (multiplier
  C, the base squared by the linear squaring network each step);
* Fermat: ``D_j^(2^m-2)`` as a square (no multiply) then ``m-2`` steps
  ``r = r * s^2`` (multiplier B);
* final: ``c_j = power * D_j^-1`` (multiplier C), ``X_j^-3 = (X_j^-1)^2 * X_j^-1``
  (multiplier A, free once the chain is done), ``X_j^-2`` and ``X_j^-4 = (X_j^-2)^2``
  (squaring networks), all in the same cycle, so the Horner constants add no latency;
* row list: alongside the chain, the row mask is walked by lowest set bit (a log-depth prefix
  OR) one row a cycle; each row's rank is written into the positions of that row.

The constants stay until the job's last codeword (``ctx.last_cw``) has been taken and the
value array is empty (release); only then does the engine take the next job's list
(``plist.ready``). Every rebuild job sends one list before its codewords, in dispatch order,
so a rebuild codeword waiting for its job's constants never blocks the list it needs.

Value array (``ers_rbd_mac``). ``2*T_MAX`` lanes of five variable multipliers
(``ers_pkg::gf_mul``, dual field); three of them (A, B, C) are shared with the constants
engine by an operand multiplexer. A rebuilt codeword loads ``Q`` into a shift register of
``2*T_MAX+4`` entries, shifted by ``2*T_MAX+4-(n-k)-pad``, ``pad = 4*ceil(e/4)-e``, so that
the top coefficient quad of ``omega`` is at the top (``Q`` is zero at and above ``n-k``, so
zeros pad ``e`` to a multiple of four); each step lane j computes
``acc = acc*X_j^-4 + w_(4r+3)*X_j^-3 + w_(4r+2)*X_j^-2 + w_(4r+1)*X_j^-1 + w_(4r)``
(multipliers A, B, D and E in parallel, a five-input XOR) and the register shifts by four
entries; ``R = max(1, ceil(e/4))`` steps. Then multiplier C gives ``e_j = c_j * acc``; it is
separate from the step multipliers, so the next codeword's steps start while the result is
formed (initiation interval ``R``).

Rows (``ers_rbd_rows``). Takes the values with a copy of the job's row list, ranks and lanes
(the next job's constants may be computed meanwhile), and sends row ``rl[k]``,
``k = 0..nrows-1``, one a cycle: lane l of the row is the value of the position with rank k
and lane l. The decision is offered when the values are taken. The emitter takes the next
codeword's values in the cycle its last row goes into the output register, when the decision
has been taken or is taken in that cycle, so the rows of back-to-back codewords follow one
another with no gap.

Rebuilt codewords of one job all have the same ``R`` and the same rows, so the unit takes one
every ``max(R, nrows)`` cycles: each then finds the row emitter free when its values are
ready and the first row follows the in handshake after a fixed ``R+3`` cycles. At ``P = 32``
(wide configuration) a codeword of RS(255,239) or RS(255,223) is 8 beats, and its positions lie
in at most 8 rows: with ``R <= 8`` (``e <= 32``) the interval is at most 8 cycles, one codeword
per 8 beats, the decode stream's full rate (an interval of ``nrows+1``, as the emitter had
before, would be 9).

Latency and throughput
----------------------

=======================================  ===================================================
path                                     cycles
=======================================  ===================================================
in handshake to kes.valid                1 (every codeword)
in handshake to first errata row valid   ``R+3``, ``R = max(1, ceil(e/4))``
in handshake to decision valid           ``R+2``
rebuilt codewords, initiation interval   ``max(R, nrows)``, nrows = rows holding a
                                         position (``max(ceil(e/4), rows)``)
other codewords                          one a cycle
first list transfer taken                ``1+ceil(p/NL)`` cycles after it is offered
last list transfer to constants ready    ``max(e+m+8, 8+L)``, L = bit length of fcr+n-k
                                         (at most 11), m = 8 or 10; 7 for e = 0; at most
                                         ``e+18``
=======================================  ===================================================

Measured in the unit bench (``RbdPerfTest``, no stalls, random positions), enterprise
(``unit_rbd_enterprise``): RS(255,239), e = 16: first row 7 cycles after the in handshake of an
isolated codeword (R = 4), initiation interval 12 with 12 rows; RS(255,223), e = 32: first row
11 cycles (R = 8), interval 15 with 15 rows; RS(528,514) in GF(2^10), e = 14: first row 7
cycles (R = 4), interval 11 with 11 rows (13, 15 and 13 with 12, 14 and 12 rows before the
emitter took its next codeword in its last row's cycle). The interval is set by the rows, not
by the Horner steps. At the enterprise rate (16 symbols a beat) a codeword of RS(255,239)
arrives every 16 beats and one of RS(255,223) with 32 positions needs at most 16 cycles (16
rows of 16), one codeword per 16 beats. Wide (``unit_rbd_wide``, ``P = 32``, ``NL = 16``):
RS(255,239), e = 16: first row 7 cycles, interval 7 with 7 rows; RS(255,223), e = 32: first row
11 cycles, interval 8 with 8 rows, the 8 beats of the codeword (31.9 input bytes per cycle at
the unit); RS(528,514), e = 14: first row 7 cycles, interval 9 with 9 rows (17 beats). The
bench checks the interval against the codeword's beats in every configuration (known issues
list the budgets the bench's back-to-back case misses).

Run with the emitter taking its next codeword in its last row's cycle (quick builds): the three
unit benches (every test but the known ``RbdPerfTest`` passing), ``top_enterprise_rebuild`` and
``top_boot_rebuild`` (9 passed each), and ``top_enterprise_perf`` ``RbdPerfTest``,
``RbdPerf223Test`` and ``RbdPerfGf10Test`` with the figures of the known issues (15.56 input
bytes per cycle and 36 and 38 cycles of latency; 13.78; 16.0): the top-level rates are set
elsewhere (the erasure unit's pass and the buffer slots, Known issues), not by the emitter.

Multipliers: ``5 * 2*T_MAX`` variable GF multipliers (160 in the enterprise configuration, 40
in boot), all in the value array; three per lane are shared with the constants engine.
Constant multipliers: ``2 * 10`` per list entry of the converter and field (``40*NL``: 320
enterprise, 80 boot, 640 wide), plus the squaring networks (linear XOR networks) of the lanes.

Handshakes and hazards
----------------------

``in.ready`` is ``kes`` free (``!kes.valid || kes.ready``) and, for a rebuild codeword, the
constants of its job ready (``ctx.slot`` equal to the job's, no release pending), the value
array able to load and the spacing counter at zero; it depends on ``in.ctx`` and registers
only (not on ``tsyn``: the spare check decides only where the codeword goes). The spare check
is an AND of the per-job mask ``i < n-k-e`` with the nonzero flags of ``Q``.

A result of the value array that the row emitter cannot take stalls the Horner steps (they
share the accumulator), so no codeword is loaded over a waiting result. The row emitter is
free again the cycle after its last row entered the output register and its decision was
taken. ``errata``, ``dec`` and ``kes`` are output registers.

Stage contents: the converter two constant multipliers per chain and stage; the chain one
multiply per stage (the broadcast ``X_k`` is a register); Fermat a squaring network and a
multiply; the final cycle a squaring network and a multiply (``X_j^-3``); the Horner step an
operand multiplexer, one multiply (four in parallel) and a five-input XOR; the row
emitter a 5-bit rank compare and an OR over ``2*T_MAX`` values per lane.
