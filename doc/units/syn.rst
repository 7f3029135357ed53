Syndrome computer (ers_syn)
===========================

Function
--------

The syndrome computer evaluates the received word of each codeword at the ``n-k`` consecutive
roots of its profile, ``S_j = r(alpha^(fcr+j))`` for ``j < n-k``, and delivers ``2*T_MAX``
syndromes with the entries at and above ``n-k`` zero. It takes ``P`` symbols a cycle from the
decode stream, in the two register stages of the 16p-2s syndrome cell of "Design and
Implementation of 100 Gbps Reed-Solomon Decoders", section 4.1.2.1 (a P-parallel Horner
evaluation), and holds each result in a result register so that the next codeword accumulates
while the previous one waits for the erasure unit.

Files: ``rtl/syn/ers_syn.sv`` (input scaling, control, result context) and
``rtl/syn/ers_syn_cell.sv`` (one syndrome: constant matrices, Horner accumulator, result
register; ``2*T_MAX`` instances). Checkers: ``dv/sva/ers_syn_chk.sv``, bound with the
protocol checker of the output by ``dv/sva/ers_syn_bind.sv``.

Interfaces
----------

==========  =================  ===============================================================
port        interface          use
==========  =================  ===============================================================
in          ers_sym_if.dst     decode stream: ``sym``, ``lane_vld``, ``sof``, ``eof``, ``ctx``
                               (``era`` is not used: an erased symbol enters with its value)
prof        ers_prof_if.user   ``cfg[ctx.prof].field``, ``nk``, ``syn_scale0``, ``syn_step``,
                               sampled with each beat
out         ers_synd_if.src    ``synd[j]`` = S_j for j < n-k, zero above; ``ctx``
==========  =================  ===============================================================

At the top level the decode stream reaches this unit, the erasure unit and the codeword buffer
through an eager fork: each branch takes a beat on its own handshake, so this unit may run up to
one beat ahead of the others or behind them. Nothing here depends on the other branches.

Algorithm
---------

The decode framing puts position ``i = n+z-1-b*P-l`` in lane ``l`` of beat ``b``, with the
``z = (-n) mod P`` front pad lanes (``lane_vld = 0``) taken as zero. Two identities remove the
run-time first consecutive root and the lane position from the constant multipliers:

* ``S_j = sum_i r_i alpha^((fcr+j)i) = sum_i u_i alpha^(j*i)`` with ``u_i = r_i alpha^(fcr*i)``:
  stage 1 scales every symbol by ``alpha^(fcr*i)``. The scale of lane ``l`` is
  ``syn_scale0[l] = alpha^(fcr*(n+z-1-l))`` on the first beat and is multiplied by
  ``syn_step = alpha^(-fcr*P)`` after every beat (both per-profile constants of the profile
  unit).
* Position ``i = (B-1-b)*P + (P-1-l)``, so Horner over the beats gives
  ``acc_j <- acc_j * alpha^(j*P) + sum_l u_l alpha^(j*(P-1-l))``; after the last beat
  ``acc_j = S_j``. The factors are fixed powers of alpha, one set per field.

Leading pad lanes are zero and do not change the result, so shortening costs nothing.

Pipeline and timing
-------------------

* Stage 1 (input cycle): lane mask (pad lanes and, in GF(2^8), bits 9:8 cleared), scale select
  (``syn_scale0`` of the codeword's profile on ``sof``, else the scale register), one variable
  multiplier for the symbol and one for the next scale per lane. Registers: the scaled lanes
  ``s1_u``, the scale register, ``sof``, ``eof``, field, ``n-k`` and context.
* Stage 2 (``ers_syn_cell``): each output bit of ``acc_j`` is one XOR tree over the ``P`` scaled
  lanes and the fed-back accumulator, masked by the constant matrices of ``alpha^(j*(P-1-l))``
  and ``alpha^(j*P)``; the GF(2^8) and GF(2^10) trees are both built and the field selects one.
  On ``sof`` the feedback is zero. The accumulator loads with every beat; on ``eof`` the result
  register loads the accumulator's next value (zero for ``j >= n-k``).

This is the thesis cell's split of products and partial sums, then sum and accumulate, with the
constant products folded into the tree of stage 2 and the variable multiply of the first
consecutive root in stage 1. Stage 1 is one variable multiply behind the profile multiplexer;
stage 2 is constant multipliers and an XOR tree. A generic Yosys mapping to two-input gates
(``synth -flatten``, ``abc -g`` with AND, NAND, OR, NOR, XOR, XNOR, ANDNOT, ORNOT, MUX; run in a
scratch area on a flat-port wrapper) gives a longest register-to-register path of 18 gates for
the enterprise set and 17 for boot, in stage 1 (profile multiplexer and multiplier).

At P = 32 (the wide set) nothing changes in structure: the same two stages, 32 lanes, 32
cells. Each output bit's XOR tree has ``(P+1)*SYM_W = 330`` candidate inputs (170 at P = 16),
about half of them selected by the constant masks: one level of two-input XOR more than at
P = 16. Synthesis and static timing of the unit on its own (``make synth CONFIG=wide
UNIT=ers_syn``, ASAP7, slow corner, core_clk 2.0 ns with the SDC's input delays; before
placement, ideal clocks):

=====================  =====================================================================
figure                 wide (P = 32, T_MAX = 16)
=====================  =====================================================================
worst setup slack      +550.5 ps, input ``ctx`` (profile multiplexer of ``syn_scale0`` and
                       ``syn_step``) through a stage 1 multiplier to ``s1_u``; the 40 worst
                       paths all start at ``ctx``
hold, slow / fast      +51.6 ps / -0.1 ps (the scale register's feedback through its
                       multiplier, before placement: no clock tree, no hold repair)
cells, area            54,110 cells, 8,225 um^2 (stage 1 and control 13,104 cells; the 32
                       syndrome cells 20 to 1,428 cells each, ``S_0`` needing no matrix)
=====================  =====================================================================

Stage 2 (the 32-lane XOR trees, the Horner feedback and the result register) does not appear
among the 40 worst paths. Timed on its own on the same netlist (OpenSTA, paths from the stage
1 registers ``s1_u``, slow corner): worst arrival 816.6 ps, slack +1,125.9 ps (``s1_u`` to the
result register of ``S_31``); from the accumulators, slack +1,352.5 ps. The XOR trees at 32
lanes take less than half the cycle, so no third stage was added and the latency stays at two
cycles.

Latency and initiation interval
-------------------------------

Counted from the cycle of the last beat's input handshake (cycle c):

* ``out.valid`` rises in cycle c+2 (stage 1 in c, stage 2 and the result register load at
  the end of c+1). This meets the architecture's budget (last beat at the syndrome input by
  cycle 4, syndromes final by cycle 6).
* One beat per cycle, with no bubble between codewords, as long as the result register is read
  within ``B-1`` cycles of ``out.valid`` (``B`` beats per codeword: 16 for RS(255,239) and 33
  for RS(528,514) at P = 16; 8 and 17 at P = 32). If it is not, the next codeword's last beat
  waits in stage 1 and
  ``in.ready`` is low from the cycle after that beat's handshake until the cycle after the
  result register is read.

Handshakes
----------

``in.ready`` is a register. It is computed for the next cycle as "stage 1 will hold a last beat
and the result register will still be occupied": the only case in which stage 1 can stall. A
stage 1 beat that is not a last beat always moves on, so no beat is accepted behind a held one.
``out`` is driven from the result register (``synd`` in the cells, ``res_ctx`` and
``res_valid`` in ``ers_syn``) and is stable while ``out.valid`` is high and ``out.ready`` low.

State
-----

* Control (reset): ``s1_valid``, ``res_valid``, ``in_ready_q``.
* Datapath (enables, no reset; each is written before it is read): stage 1 lanes, scale
  register, beat attributes and context; per syndrome the accumulator and the result register;
  the result context.

Parameters
----------

``P >= 1``; ``T_MAX >= 1`` with ``2*T_MAX`` within ``CNT_W``; ``N_PROFILES`` 1..8. Checked at
elaboration with ``$fatal``.

Resources
---------

==============================================  ========================  ==========  ======  ======
item                                            count                     enterprise  boot    wide
==============================================  ========================  ==========  ======  ======
variable multipliers (stage 1)                  2P                        32          8       64
constant matrices per field (stage 2)           2*T_MAX*(P+1)             544         40      1,056
flops                                           20P + 40*T_MAX + control  1,018       298     1,338
two-input gates, generic mapping                                          27,105      3,959
==============================================  ========================  ==========  ======  ======

The constant matrices are not separate multipliers: they fold into the XOR trees, which the
mapping shares between syndromes.

Checkers
--------

``ers_syn_chk`` asserts the input framing (``sof`` first, one ``sof`` per codeword, constant
context, ``eof`` exactly at the profile's beat count, ``2 <= n-k <= 2*T_MAX``), the stage 1
hold (``in.ready`` low while stage 1 holds a last beat, no beat accepted behind it), the result
register (never overwritten before it is read, held until read, equal to ``out.valid``, at most
two codewords between the last beat and the output), the output order (contexts in the order
of the last beats) and the zero syndromes at and above ``n-k``. ``ers_chk_vr`` checks the
output's valid/ready protocol and payload stability.

Verification run
----------------

The unit bench ``dv/unit/syn`` (written from the specification by the verification engineer;
expected syndromes from the Python model) passed in both parameter sets: ``unit_syn_enterprise``
and ``unit_syn_boot``, four tests each (random codewords of every profile table with random
stalls on both sides, back-to-back full rate, directed edge words, reset under traffic), with
the checkers above bound. Full rate measured 1.000 beats per cycle and a latency of 2 cycles
in both sets. Verilator ``-Wall`` and slang report nothing on the enterprise and boot
configurations.

Wide set (``unit_syn_wide``: P = 32, T_MAX = 16, eight profiles, the enterprise profile
tables; ``dv/run.py --only unit_syn_wide``): 4 of 4 tests pass with the checkers bound; full
rate 470 beats in 470 cycles (1.000 beats per cycle, no bubble over 40 codewords of mixed
profiles, two-beat RS(63,50) codewords among them), last beat to syndromes 2 cycles for every
codeword. ASAP7 synthesis and timing of the wide set as above. Not run: gate-level simulation,
formal proofs, ASAP7 synthesis of the enterprise and boot sets.
