Key-equation solver (ers_kes, ers_kes_bank)
============================================

Function
--------

The solver turns the errata syndromes of one codeword into its error locator ``sigma`` and its
high-order errata evaluator ``omega``, and passes the erasure locator ``Gamma`` on unchanged.
It is an erasure-seeded RiBM systolic array (the reformulated inversionless Berlekamp-Massey
algorithm of "VLSI Architectures for Forward Error-Control Decoders: RS Decoder
Architectures", the family of the ePIBMA of "Design and Implementation of 100 Gbps
Reed-Solomon Decoders", section 3.1.3.1), one iteration per cycle, with the ``3t+1``
processing elements of the RiBM (cells ``0..3t``, ``t = T_MAX``). The array runs the
Berlekamp-Massey recursion of the errors' part of the errata locator on the errata (Forney)
syndromes: its evaluator part is seeded with them and its locator part with 1, so the locator
it delivers is ``sigma`` (at most ``t+1`` coefficients) and not the errata locator
``psi = sigma Gamma`` (up to ``2t+1``), which is what lets the ``3t+1`` cells hold both
results for every erasure count (see "Algorithm"). The results come out of the array after
``(n-k)-e`` iterations for every e; no other arithmetic follows.

``ers_kes_bank`` holds ``N_SOLVERS`` solvers (two in the enterprise configuration, one in
boot, four in wide), uses them in strict rotation, so results leave in arrival order, and owns
the output register that all of them write. Nothing in the bank depends on the solver count
beyond the width of its one-hot pointers and of the collect AND-OR (see "Hazards and
ordering").

Skip tokens (architecture, "Rebuild path"): a codeword that the rebuild unit has decided comes
as a transfer with ``skip = 1``. The bank passes it through like an erasure overflow: it takes
its turn in the rotation, its solver runs no iteration (the overflow seed, one shift), and it
leaves in order with ``skip = 1`` and its context, with the overflow codeword's latency. The
Chien search only drops its erasure flags.

Files: ``rtl/kes/ers_kes_bank.sv`` (bank, output register, degree correction),
``ers_kes.sv`` (one solver: load, control, result), ``ers_kes_pe.sv`` (processing element).
Checkers: ``dv/sva/ers_kes_chk.sv``, bound with the protocol, one-hot and ready checkers by
``dv/sva/ers_kes_bind.sv``. Compile order: ``ers_kes_pe.sv``, ``ers_kes.sv``,
``ers_kes_bank.sv``, after the common interfaces.

Interfaces
----------

==========  ================  =================================================================
port        interface         use
==========  ================  =================================================================
in          ers_kes_if.dst    ``tsyn`` = Q, the errata syndromes: ``Q_i`` = coefficient ``e+i``
                              of the full product Gamma(x)S(x), ``i < n-k`` (zero above; Q = S
                              when e = 0), ``gamma`` = Gamma (degree e, ``gamma[0] = 1``),
                              ``n_era`` = e, ``overflow`` (e > n-k), ``skip`` (a skip token:
                              the other fields are ignored), ``ctx``; one codeword per
                              transfer
prof        ers_prof_if.user  ``nk[ctx.prof]`` (n-k, 2..2*T_MAX, odd allowed) and
                              ``cfg[ctx.prof].field``, sampled in the input transfer
out         ers_loc_if.src    ``sigma`` (error locator, coefficients 0..T_MAX, zero above its
                              degree), ``gamma`` (the input's erasure locator, unchanged),
                              ``omega`` (``omega[j]`` = coefficient (n-k)+j of
                              sigma(x)Gamma(x)S(x), S the plain syndromes, zero from n-k up);
                              ``sigma`` and ``omega`` carry one common nonzero scale factor,
                              ``gamma`` none; ``sig_deg`` (the degree of ``sigma``), ``n_era``,
                              ``fail``, ``overflow``, ``skip`` (the input's), ``ctx``
==========  ================  =================================================================

The output contract is the architecture's "Solver result and Forney's formula" and the Chien
search and evaluator's chapter.

The bank's ``in.ready`` is a register: it takes the next value of the dispatch solver's
``in.ready`` register (each solver exports that value as ``in_ready_next``), so it equals the
dispatch solver's ``in.ready`` in every cycle (asserted) without a multiplexer behind the flop.
The bank's ``out`` is its output register. ``out.ready`` only reaches next-state logic (the
output register's enable, the promise below and through it the solvers' ``in.ready``
registers), never ``in.ready`` within a cycle.

Inside the bank each solver's ``out`` is a result port driven by the solver's last
iteration: ``valid`` is high in the cycle the last iteration runs, and that cycle is chosen
so that the bank takes the result in it (``valid`` implies ``ready``, asserted). The bank
tells a solver one cycle ahead that a result offered in the next cycle will be taken
(``res_sure``: the solver is then the collect solver and the output register is then empty).
Beside ``out`` a solver gives ``out_hazard``, ``out_len`` (the final BM length L of the error
part) and ``out_kfail`` (the step-counter failure) for the bank's degree correction.

Erasure locator: each solver registers ``gamma`` at its input transfer, with the codeword's
other attributes (context, e, field), and offers it with its result; the bank's collect
multiplexer moves it into the output register with the rest. A FIFO in rotation order would
hold the same ``N_SOLVERS`` entries (a solver holds one codeword at a time, and its result
leaves before the solver's next codeword is offered as a result), written at the dispatch
pointer and read at the collect pointer: the same storage plus pointers and a second
multiplexer, so the register per solver is the smaller choice. ``gamma`` is not examined
(with ``overflow`` set the interface leaves it undefined; it is passed on all the same).

Algorithm
---------

Notation: N = n-k, e erasures, R = N-e iterations, t = T_MAX. Polynomials are lowest degree
first; cell i of the array holds ``delta_i`` and ``theta_i``, ``i = 0..3t``.

Readout positions. The cell ``f`` where sigma's constant term lands after the R iterations is
one of a fixed set chosen at the load: ``f_k = min(t + 2^(k+1) - 2, 2t)``, ``k = 0, 1, ...``
up to the first that reaches 2t (enterprise, t = 16: cells 16, 18, 22, 30, 32; boot, t = 4:
cells 4, 6, 8). A codeword takes the lowest ``f_k`` at or above ``floor((N+e)/2)``.

Erasure-seeded initialization:

* ``delta_i(0) = theta_i(0) = Q_i`` for ``i < N`` (cells ``0..N-1``);
* ``delta_i(0) = theta_i(0) = 1`` at ``i = f+R`` (at or above N, so the two never overlap);
  zero elsewhere;
* ``gamma(0) = 1``, step counter ``k(0) = 0``, error-part length ``L(0) = 0``.

Iteration ``r = 0..R-1`` (RiBM, ``delta_(3t+1) = 0``):

* ``delta_i(r+1) = gamma(r) delta_(i+1)(r) + delta_0(r) theta_i(r)``, every cell;
* if ``delta_0(r) != 0`` and ``k(r) >= 0``: ``theta_i(r+1) = delta_(i+1)(r)``,
  ``gamma(r+1) = delta_0(r)``, ``k(r+1) = -k(r)-1``, ``L(r+1) = r+1-L(r)``;
* else ``theta(r+1) = theta(r)``, ``gamma`` kept, ``k(r+1) = k(r)+1``.

Readout after R iterations: ``sigma_j = delta_(f+j)``, ``j = 0..t`` (cells above 3t read
zero); ``omega_j = delta_j`` for ``j < f``, zero for ``j >= f``.

Why it works. The content of the array is linear in its seed and moves down one cell per
iteration: after r iterations cell i holds coefficient ``i+r`` of ``sigma_r(x) D(x)``, D the
seed polynomial and ``sigma_r`` the BM polynomial of degree at most ``L(r)``. The cell-0
discrepancies are the coefficients of ``sigma_r Q``, so the recursion is the Berlekamp-Massey
recursion on the errata syndromes, whose solution for a correctable codeword (``2v+e <= N``)
is the error locator ``sigma`` of degree v (the Forney-syndrome formulation; L = v). The
seed's 1 at cell ``f+R`` leaves ``sigma`` itself in cells ``f..f+v``. The Q part leaves in cell
j coefficient ``j+R`` of ``sigma Q``, that is coefficient ``N+j`` of ``sigma Gamma S`` (the
coefficients of ``Gamma S`` below e that Q leaves out only reach degrees below N because
``deg sigma <= R``): the high-order errata evaluator, nonzero only in cells ``j < v+e``
(its top is coefficient ``v+N-1`` of ``sigma Q`` at cell ``v+e-1``).

Why 3t+1 cells suffice. The two parts must not meet, and the seed must fit:

* the evaluator ends below cell ``e+v <= e + floor((N-e)/2) = floor((N+e)/2) <= f``;
* ``sigma`` ends at cell ``f+v <= 3t``, and during the iterations the locator part stays
  between cells ``f+R-r`` and ``f+R``, so the seed cell ``f+R`` is the highest cell it
  reaches: ``f+R <= 3t`` is needed. With ``f = f_k`` chosen as above this holds for every
  ``N <= 2t`` and ``e <= N`` (the positions are the greedy cover of the intervals
  ``[floor((N+e)/2), 3t-N+e]``: for N = 2t, ``f = t`` serves ``N+e <= 2t+1``, and each next
  position ``2f_k+2-t`` is the upper end of the first interval it has to serve; checked by a
  scratch script for every t up to 32, every N up to 2t and every e up to N). The
  evaluator needs at most 2t cells (``v+e <= N <= 2t``) and sigma ``t+1``; in total
  ``f+R <= 3t`` holds, so the 3t+1 cells of the RiBM are enough. With the errata locator
  (seeding Gamma instead of 1) the locator part would need up to 2t+1 cells beside 2t evaluator
  cells, ``4t+1`` in all.
* For a failing codeword the parts may overlap: the test below then sets ``fail``. With
  ``2L+e <= N`` the Q part ends below cell ``L+e <= floor((N+e)/2) <= f`` (the BM polynomial
  has degree at most L), so the readout of a codeword that passes the test is never
  contaminated, and a contaminated one has ``2L+e > N``.

Seeding the locator part always at cell 3t as the plain RiBM does (``f = 3t-R``) would also
work but needs a 2t+1-way selection of sigma; ``f = floor((N+e)/2)`` needs
t+1 ways per n-k and 2t over all profiles. The fixed set above needs ``ceil(log2(t+2))`` ways
(five at t = 16, three at t = 4), selected by a one-hot register written at the load.

The counter here is ``k = r - 2L`` of the error part and starts at 0. The specification's
"step counter from -e" is the same counter written for the errata length ``L+e`` and the
global step ``r+e``: ``(r+e) - 2(L+e)`` starts at ``-e``, and the swap test is then "at least
``-e``".

Special seeds, so that every non-overflow codeword runs at least one iteration and the result
is always the value the last iteration writes:

* e = 0 (R = N, ``f = t``): iteration 0 runs in the load cycle on the input (below); N-1
  follow.
* e = N (R = 0): the seed is loaded one cell up (cell 0 zero, the 1 at ``f+1 <= 2t+1 <= 3t``)
  and one iteration with ``delta_0 = 0`` and ``gamma = 1`` shifts it back: ``sigma = 1``,
  ``omega`` the coefficients ``N..2N-1`` of Gamma*S (the Q cells), ``fail = 0``.
* Overflow (``overflow`` set or ``n_era > n-k``): ``f = t`` and a 1 alone in cell ``t+1``, one
  iteration: ``sigma = 1``, ``omega = 0``, degree 0, ``fail = 0``, ``overflow = 1`` (the
  erasure overflow is its reason); the Chien search treats it as uncorrectable.
* Skip token (``skip`` set): the overflow seed and its one iteration, whatever ``tsyn``,
  ``n_era`` and ``overflow`` hold: ``sigma = 1``, ``omega = 0``, degree 0, ``fail = 0``;
  ``gamma`` and ``n_era`` pass as for any codeword, ``overflow`` is the input's (set also for
  ``n_era > n-k``), ``skip = 1``. The interfaces define none of these fields for a skip token;
  they are deterministic only so that the path is that of an overflow codeword.

Degree and failure
------------------

``sig_deg`` is the degree of the output ``sigma``. ``fail`` is set when that degree differs
from the BM length L or ``2L + e > N`` (the same test as for the errata locator, of length
``L+e``); after the R iterations ``k = R - 2L``, so the second test is the sign of the final
``k``.

The last iteration writes ``sigma_j = gamma A_j + delta_0 B_j`` with ``A_j = delta_(f+1+j)``,
``B_j = theta_(f+j)`` and ``gamma != 0``. The solver keeps nonzero flags of the ``delta`` of
cells ``t+1..3t`` (registered with every write) and of the ``theta`` of cells ``t..3t``
(theta takes ``delta_(i+1)`` on a swap, so its flags take the delta flags one cell up),
selects the window at ``f`` by the registered one-hot position, and predicts, from registers
only, the leading one of ``A or (delta_0 != 0 and B)``. That is the degree exactly unless
both terms are nonzero at the predicted top (a tie: the sum may cancel). A tie needs
``delta_0 != 0`` in the last iteration, which a codeword with ``2v+e < N`` never has (its
discrepancies are zero from iteration 2v on); at full capacity (``2v+e = N``, then ``2L = R``)
and beyond it a tie is common. Then the solver raises ``out_hazard`` and the bank, in the
cycle after it took the result, computes degree and failure again from the registered
``sigma`` (nonzero flags, leading one, one-hot test against L; no multiplier) before it shows
the result. A correctable codeword never cancels, but the bank cannot know that without the
test, so such codewords take one cycle more. The final length and counter for the test (swap
or not in the last iteration) come from registers and the swap decision (``delta_0`` and
``k``). When L > t the test fails on the counter (``2L > 2t >= N``), so the t+1 coefficients
of the window always hold the whole of a passing ``sigma``.

Pipeline and latency
--------------------

Counted from the bank's input handshake cycle (cycle 0) to the first cycle with the bank's
``out.valid``, the output register being free:

=============================  ===============================================================
codeword                       latency (cycles)
=============================  ===============================================================
e = 0                          N (RS(255,239): 16); N+1 with a hazard (only for 2v >= N:
                               8 errors or more)
0 < e < N                      R+1 = N-e+1; R+2 with a hazard (only for 2v+e >= N)
e = N                          2
overflow (e > N)               2
skip token                     2
=============================  ===============================================================

Cycle by cycle, e = 0: the array, counters and flags load at the end of cycle 0 with the
values of iteration 0; iterations 1..N-1 run in cycles 1..N-1; in cycle N-1 the values the last
iteration writes go through the solver's readout selection and the bank's one-hot collect
multiplexer into the output register; ``out.valid`` from cycle N. e > 0: the seed loads at the
end of cycle 0 (no multiplier), iterations in cycles 1..R, ``out.valid`` from R+1.

The latency decreases with e; it never exceeds the e = 0 figure. Against the architecture's
budget for RS(255,239) (n-k = 16 cycles from the input handshake to the result): met for
every codeword below full capacity, one cycle over (17) for a codeword whose last iteration has
a tie at the locator's top. Measured (isolated codewords, v = 0 and v = floor((N-e)/2) for
every e; see "Verification" for the harness): RS(255,239): e=0: 16/17, e=1: 16, e=2: 15/16,
e=3: 14, ..., e=14: 3/4, e=15: 2, e=16: 2; RS(528,514): e=0: 14/15, e=1: 14, ..., e=12: 3/4,
e=13: 2, e=14: 2; boot, RS(255,247) and RS(528,520): e=0: 8/9, e=1: 8, ..., e=6: 3/4, e=7: 2,
e=8: 2. The table and these figures are those of the earlier 4t+1-cell solver.

The last iteration runs only in a cycle for which the bank has promised the take; otherwise the
array waits before it (the promise needs the output register empty one cycle ahead, so a result
whose output register is only freed in a cycle leaves one cycle later than it could).

Initiation interval: a solver takes its next codeword in the cycle its last iteration runs
(``in.ready`` is high in that cycle when the promise was given), so its interval equals the
latency minus one: N for e = 0 (the next codeword then loads without the first iteration in the
load cycle, the multipliers being busy: N iterations after the load), R+1 for e > 0. The bank's
interval for a stream of codewords of one n-k at e = 0 is then ``N / N_SOLVERS``: 16 cycles
for RS(255,223) with two solvers, 8 with the wide set's four, one RS(255,223) codeword every
``B = 8`` beats at P = 32 (architecture, "32-symbol configuration"). With two
solvers in rotation a codeword every B = 16 cycles is taken without a bubble at n-k = 16 and at
n-k = 2*T_MAX = 32 (measured for RS(255,239), RS(528,514), RS(255,223) and RS(1023,991):
batches of t errors, e = n-k, random errata and the worst case e = 1 with the BM length
reaching n-k-e, no codeword taken late; boot, one solver, one codeword every 64 and 132
cycles: none late). A solver whose promise does not come holds its second-to-last state; with
strict rotation that costs no throughput, because results leave in dispatch order anyway.

A skip token holds its solver as an overflow codeword does: loaded in its handshake cycle,
offered in the next. Tokens back to back leave one every two cycles (the promise needs the
output register empty one cycle ahead): measured 16 tokens taken in 28 cycles (enterprise) and
30 (boot). In a stream of one codeword per B cycles in which some codewords are skip tokens,
no codeword or token waits (measured: RS(255,239) and RS(528,514), B = 16 and 33, batches of
16 with random tokens among codewords with t errors, e = n-k, random errata and the worst
case; boot, RS(255,247) and RS(528,520), B = 64 and 132: none taken late). The other
codewords' figures are unchanged by the token path.

Stage contents (timing at 500 MHz): the iteration is one variable multiplier pair and a
two-input XOR per cell; the nonzero flags add a 10-input OR behind it into flag registers. The
last iteration's values go to the bank's output register through the readout selection (a
one-hot AND-OR of at most five inputs for sigma, one AND for omega, both selected by
registers), the one-hot collect AND-OR (two inputs in the enterprise bank, four in wide) and the
register enable. The degree and failure predictions are the same selection on registered flags, OR
trees and one-hot tests, and the swap decision (a zero test of the registered ``delta_0`` and
the sign of ``k``). The load cycle of an e = 0 codeword is the second multiplier of cells
``0..2t-1`` (``Q_0 Q_i``, operands selected by the idle state register), a three-input XOR
and the load multiplexers; for e > 0 it is multiplexers and small arithmetic only (profile
lookup, ``floor((N+e)/2)`` against the positions, ``f+R`` and its one-hot decode). The
bank's correction cycle is zero tests, a leading-one detector and a one-hot test on its
registers.

Synthesis and static timing of the bank on its own (``make synth UNIT=ers_kes_bank``, ASAP7,
slow corner, core_clk 2.0 ns with 50 ps uncertainty, inputs arriving 600 ps into the cycle by
the SDC; before placement, ideal clocks):

==========  ==========  ======================================================================
enterprise  boot        path (slack in ps; boot: worst setup and hold only)
==========  ==========  ======================================================================
+273.5      +435.2      worst setup: input ``ctx`` (profile lookup, ``floor((N+e)/2)`` against
                        the positions, ``f+R``, its decode, the e = 0 first iteration, the load
                        multiplexer) to a ``delta`` nonzero flag of the load
+385.7                  input ``tsyn`` to the output register's ``sigma``, through the
                        idle-time operands of the second multiplier (false in function: an
                        idle solver offers no result)
+639.2                  worst register to register: solver state to the bank's ``in.ready``
                        (promise, the solvers' ``in_ready_next``)
+761.6                  registers to the output register's ``sigma`` (solver state, result
                        take, register enable)
+841.2                  array registers to the output register's ``sigma`` (last iteration,
                        readout selection, collect AND-OR, enable)
+902.8                  array registers to the output register's ``omega``
+882.3                  array registers to the array's ``delta`` (one iteration)
+766.4                  registers to ``sig_deg`` / ``fail`` of the output register
+807.6                  registers to the nonzero flags
+51.9/+0.4  +51.8/+0.3  hold at the slow / fast corner
==========  ==========  ======================================================================

On the array-to-``sigma`` path the readout selection is two cells (an AO222 and an AO221,
about 105 ps) between the multiplier's XOR tree and the collect AND-OR; the path starts at
``delta_0`` and its broadcast buffers to the 97 multipliers.

Area: enterprise 78,799 cells, 9,851 um^2 (the two solvers 37,894 and 37,721 cells); boot
11,965 cells, 1,480 um^2.

Wide set (``make synth CONFIG=wide UNIT=ers_kes_bank``, four solvers, same corner, clock and
SDC): worst setup +299.2 ps, the enterprise set's worst path (input ``ctx`` through the
profile lookup, the readout-position choice and the e = 0 first iteration to a ``delta``
nonzero flag of the load), now in each of the four solvers between +299.2 and +305.6 ps; the
20 worst paths are all of that kind, so the four-input collect AND-OR, the promise and the
bank's ``in.ready`` (one-hot pointers of four bits) stay below them. Hold +48.9 ps at the slow
corner, -1.3 ps at the fast one (a solver's theta flag register, before placement: no clock
tree, no hold repair). Area 156,360 cells, 19,317 um^2 (solvers 37,713 to 37,843 cells each,
bank output register and control 5,153). No stage was added; the latencies above hold.

State
-----

* Array: ``delta``, ``theta`` per cell (2(3t+1) symbols); ``gamma``; ``k`` (signed, 7 bits);
  L; iteration index; iterations left.
* Codeword: the erasure locator (2t+1 symbols), field, e, overflow, skip, context, the one-hot
  readout position and the evaluator mask (2t bits, cells below f).
* Result: nonzero flags of the ``delta`` of cells ``t+1..3t`` and of the ``theta`` of cells
  ``t..3t``; the promise register.
* Bank: output register (sigma, gamma, omega, degree, erasure count, fail, overflow, skip,
  context),
  its full, shown (``out.valid``) and pending flags and the pending length and counter flag,
  dispatch and collect pointers, ``in.ready``.
* Control (reset): solver state (``ST_IDLE``, ``ST_BM``), ``in.ready``, iterations left,
  promise, counters, the bank's pointers, ``in.ready`` and output flags. Datapath registers
  have enables and no reset; every one is written in the input transfer or before it is read.

Hazards and ordering
--------------------

* A new codeword loads in the cycle the previous one's last iteration runs: the load has
  priority over the iteration in every register, and the bank's output register takes the
  last iteration's values (and the held erasure locator, position and mask) at the same edge.
* The e = 0 first iteration uses the evaluator cells' multipliers only while the solver is idle
  (state register); a codeword taken in a last-iteration cycle loads its plain seed instead.
* The bank dispatches codeword c to solver ``c mod N_SOLVERS`` and moves results into the
  output register in the same order, skip tokens included (a token is a codeword of the
  rotation); the collect pointer advances when a result moves in. The
  promise goes to the solver that is the collect solver in the next cycle, only when the output
  register is then empty, so at most one solver holds it.
* None of this assumes two solvers. The pointers are one-hot rotations of ``N_SOLVERS`` bits;
  ``in.ready`` is the OR of ``disp_next & in_ready_next`` over all solvers; the promise is the
  next collect pointer gated by the output register's next occupancy, so whatever the count,
  solvers other than the collect solver wait at their second-to-last state (a later codeword
  with a short run cannot overtake an earlier long one); a hazard result keeps the output
  register occupied for its correction cycle and so delays only the next promise; each
  solver's erasure locator register leaves with its own result through the collect AND-OR. The
  bank holds at most ``N_SOLVERS + 1`` codewords (one per solver, one in the output register):
  with ``out.ready`` low, ``in.ready`` falls once every solver holds a finished codeword.
* n-k and the field are sampled at the input transfer; the profile is locked while the
  codeword is in flight.

Parameters
----------

* ``T_MAX >= 1`` (``2*T_MAX`` must fit ``CNT_W``), ``N_PROFILES`` 1..8, ``N_SOLVERS >= 1``;
  checked at elaboration with ``$fatal`` (and that the highest readout position is 2t).
* Array cells ``3*T_MAX+1``; readout positions ``f_k`` as above; evaluator cells ``0..f-1``.

Resources
---------

============================  ====================  ==========  ======
block (per solver)            variable multipliers  enterprise  boot
============================  ====================  ==========  ======
RiBM array, 3t+1 cells        2(3t+1) - 1           97          25
============================  ====================  ==========  ======

The last cell's ``gamma * delta_(3t+1)`` product has a zero operand and folds away. The
enterprise bank has 194 multipliers for two solvers (258 with the earlier 4t+1-cell array).
Registers per solver: 2(3t+1) array symbols and 2t+1 erasure locator symbols (131 symbols at
t = 16, as the earlier array's 2(4t+1)+1); the bank's output register is ``(t+1)+(2t+1)+2t``
symbols (82 at t = 16, 65 before).

Verification
------------

Run for this version of the unit:

* Verilator ``-Wall`` and slang with a harness top around the bank (T_MAX 16 with two solvers,
  4 with one, and 1 with three): no warning in the solver's files. Verible format check of the
  solver's files. Yosys's elaboration check (the checks of ``make elab``) with the bank as top
  in both configurations: no error or warning. ``make lint`` and ``make elab`` on ``ers_top``
  fail in the Chien search, which did not yet take the new result interface when this chapter
  was written.
* The tests of the earlier unit bench (random, capacity-edge with 2v+e = n-k and n-k+1 for
  every e, directed, every-e on every profile with a random, an at-capacity and a
  beyond-capacity case each, back to back with random stalls on both sides, full-rate and
  reset-under-traffic), with their checks rewritten for this result interface and run outside
  the repository: expected ``sigma`` from the model's field arithmetic and error positions,
  ``omega`` the model's high-order evaluator, both after normalizing by ``sigma[0]``,
  ``gamma`` equal to the input, ``sig_deg = v``, ``fail = 0``; beyond capacity, ``fail``
  equal to the model's erasure-seeded Berlekamp-Massey degree rule and, when it is 0,
  ``sigma Gamma`` equal to the model BM's locator and ``omega`` its high-order evaluator;
  overflow ``sigma = 1``, ``omega = 0``, degree 0. Enterprise parameters (T_MAX 16, two
  solvers, GF(2^8) and GF(2^10), odd n-k) and boot (T_MAX 4, one solver), each with two
  seeds: 6 of 6 tests pass in each of the four runs (enterprise: 1,474 codewords checked per
  run in the random, capacity, directed and every-e tests, the every-e test's 895 with 289
  beyond capacity; boot: 408); the
  solver's bound checkers, adapted to the new payload, raised nothing. The boot run with a
  mutant (the evaluator mask one cell too high) fails all six.
* A Python model of the array with these readout positions (scratch, outside the repository,
  GF(2^8), t = 4, 8, 16, n-k = 2t, 2t-1 and 2t-3, fcr 0, 1 and 5, with errors and erasures
  into a Chien search and Forney's formula of the architecture): 300 of 300 random codewords
  at capacity decode exactly; of 400 beyond capacity (2v+e = n-k+1 or n-k+2) 350 are
  declared failing and 50 decode to a word whose syndromes match, none declared correctable
  with a wrong result.
* A directed test of the degree correction: beyond-capacity inputs whose last iteration
  cancels the coefficient at the predicted top (found by a Python model of the array written
  from the algorithm above, 23 inputs per configuration over the profiles with n-k <= 16):
  passes in both configurations, and fails in both with the hazard output forced to 0.
* Synthesis and static timing as above (enterprise and boot; wide with four solvers).
* Not run: the repository's unit bench as rewritten for this interface, the top-level benches,
  formal proofs, coverage, layout.

Skip tokens (``dv/unit/kes/test_kes_skip.py``, ``KesSkipTest``, written from the
architecture's "Rebuild path" and the interfaces' ``skip``): tokens alone and in runs of up to
three, with a random payload, interleaved with random codewords of every table's profiles
under random stalls on both sides: every result in input order with its context, ``skip = 1``
exactly on the tokens' results (every test of the bench checks ``skip = 0`` on every
other result); isolated tokens within the overflow codeword's latency (2 cycles: measured 2);
the paced stream above. The solver's checker asserts that a token is loaded with no iteration
to run. ``unit_kes_enterprise`` and ``unit_kes_boot``: 8 of 8 tests pass in each (16 passed,
0 failed), the isolated-codeword latencies per e equal to the table above.

Rotation at the rate limit (``dv/unit/kes/test_kes_bank.py``, ``KesBankTest``, written from the
architecture's "Key-equation solver" and "32-symbol configuration"): on the table's
``n-k = 2*T_MAX`` GF(2^8) code with t errors and no erasure in every codeword (the longest
solver run), (1) one codeword every B cycles, result always taken: a codeword taken late fails
where ``B * N_SOLVERS >= n-k``, and so does a bank that never holds ``N_SOLVERS`` codewords with
no result shown (every solver busy); (2) the same codewords back to back: the bank's initiation
interval over whole rotations is checked against ``ceil((n-k)/N_SOLVERS)`` and, where the
solvers keep up, against B; (3) the paced stream with ``out.ready`` low for 120 cycles, then
random: the bank must hold between ``N_SOLVERS`` and ``N_SOLVERS + 1`` codewords at the end of
the stall, and every result comes in order; (4) mixed runs of long codewords, e = n-k,
overflow, skip tokens and random codewords of every profile with random stalls on both sides.
Values are checked as in every test (erasure locators included). Measured (``dv/run.py --only
unit_kes``):

==========  =========  ==========================================================================
set         solvers    RS(255,223) (RS(255,247) for boot), t errors each
==========  =========  ==========================================================================
wide        4          B = 8: 0 of 32 late, 4 codewords in the bank with no result shown;
                       back to back: interval 8.00 cycles (bound 8, B = 8), 31.9 input B/cycle;
                       120-cycle output stall: 5 codewords taken and held
enterprise  2          B = 16: 0 of 32 late; back to back: 16.00 cycles (bound 16); stall: 3
                       taken and held
boot        1          B = 64: 0 of 32 late; back to back: 8.00 cycles (bound 8); stall: 2
                       taken and held
==========  =========  ==========================================================================

``unit_kes_wide`` (P = 32, T_MAX = 16, four solvers, eight profiles; the enterprise profile
tables): 9 of 9 tests pass, with the bound checkers (one-hot pointers of four bits, the bank's
``in.ready`` against the dispatch solver's); isolated latencies per e equal to the enterprise
figures above; full rate at B = 8 (RS(255,239), RS(255,223)) and 17 (RS(528,514)): no codeword
taken late in any batch (t errors, e = n-k, random, worst case); skip tokens in a stream of one
codeword every 8 cycles: none late; 16 tokens back to back taken over 24 cycles. A mutant
that rotates the dispatch pointer the other way (the same as the original with two solvers, so
invisible to the enterprise bench) fails ``KesBankTest`` in ``unit_kes_wide`` (results out of
order from the first paced batch on), run on a scratch copy.
