Key-equation solver (ers_kes, ers_kes_bank)
============================================

Function
--------

The solver turns the errata syndromes of one codeword into its errata locator and its
high-order errata evaluator. It is an erasure-seeded RiBM systolic array (the reformulated
inversionless Berlekamp-Massey algorithm of "VLSI Architectures for Forward Error-Control
Decoders: RS Decoder Architectures", the family of the ePIBMA of "Design and Implementation of
100 Gbps Reed-Solomon Decoders", section 3.1.3.1), one iteration per cycle, with ``4t+1``
processing elements for ``t = T_MAX``: the ``3t+1`` cells of the RiBM and ``t`` more on the
evaluator side. The extra cells are needed because the errata evaluator of a codeword with
e erasures and v errors has ``v+e`` coefficients, up to ``2t``, while the RiBM's ``3t+1`` cells
hold a locator of up to ``2t+1`` coefficients and only ``t`` evaluator coefficients. The
specification's "3t processing elements" is read as the RiBM array for hard decoding; with
erasures up to ``n-k`` the array is ``t`` cells longer (a specification decision, see
"Algorithm"). The locator and the evaluator come out of the array after ``(n-k)-e``
iterations for every e; no other arithmetic follows.

``ers_kes_bank`` holds ``N_SOLVERS`` solvers (two in the enterprise configuration, one in
boot), uses them in strict rotation, so results leave in arrival order, and owns the output
register that all of them write.

Files: ``rtl/kes/ers_kes_bank.sv`` (bank, output register, degree correction),
``ers_kes.sv`` (one solver: load, control, result), ``ers_kes_pe.sv`` (processing element).
Checkers: ``dv/sva/ers_kes_chk.sv``, bound with the protocol, one-hot and ready checkers by
``dv/sva/ers_kes_bind.sv``. Compile order: ``ers_kes_pe.sv``, ``ers_kes.sv``,
``ers_kes_bank.sv``, after the common interfaces.

Interfaces
----------

==========  ===============  ==================================================================
port        interface        use
==========  ===============  ==================================================================
in          ers_kes_if.dst   ``tsyn`` = Q, the errata syndromes: ``Q_i`` = coefficient ``e+i``
                             of the full product Gamma(x)S(x), ``i < n-k`` (zero above; Q = S
                             when e = 0), ``gamma`` = Gamma (degree e, ``gamma[0] = 1``),
                             ``n_era`` = e, ``overflow`` (e > n-k), ``ctx``; one codeword per
                             transfer
prof        ers_prof_if.user ``nk[ctx.prof]`` (n-k, 2..2*T_MAX, odd allowed) and
                             ``cfg[ctx.prof].field``, sampled in the input transfer
out         ers_loc_if.src   ``lambda`` (errata locator, coefficients 0..2*T_MAX),
                             ``omega`` (``omega[j]`` = coefficient (n-k)+j of lambda(x)*S(x),
                             S the plain syndromes), one common scale factor; ``lam_deg`` (the
                             degree of ``lambda``), ``n_era``, ``fail``, ``overflow``, ``ctx``
==========  ===============  ==================================================================

The output contract is the one the Chien search and evaluator expects (its chapter); it did
not change with the erasure rework, so that unit is unchanged.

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
Beside ``out`` a solver gives ``out_hazard``, ``out_len`` (the final errata BM length L+e) and
``out_kfail`` (the step-counter failure) for the bank's degree correction.

Algorithm
---------

Notation: N = n-k, e erasures, R = N-e iterations, t = T_MAX. Polynomials are lowest degree
first; cell i of the array holds ``delta_i`` and ``theta_i``; cells ``0..2t-1`` are the
evaluator part, ``2t..4t`` the locator part.

Erasure-seeded initialization:

* ``delta_i(0) = theta_i(0) = Q_i`` for ``i < 2t`` (zero at and above N);
* ``delta_i(0) = theta_i(0) = Gamma_j`` at ``i = 2t+R+j``, ``j = 0..e`` (top coefficient at cell
  ``2t+N <= 4t``); zero elsewhere in the locator part;
* ``gamma(0) = 1``, step counter ``k(0) = 0``, error-part length ``L(0) = 0``.

Iteration ``r = 0..R-1`` (RiBM, ``delta_(4t+1) = 0``):

* ``delta_i(r+1) = gamma(r) delta_(i+1)(r) + delta_0(r) theta_i(r)``, every cell;
* if ``delta_0(r) != 0`` and ``k(r) >= 0``: ``theta_i(r+1) = delta_(i+1)(r)``,
  ``gamma(r+1) = delta_0(r)``, ``k(r+1) = -k(r)-1``, ``L(r+1) = r+1-L(r)``;
* else ``theta(r+1) = theta(r)``, ``gamma`` kept, ``k(r+1) = k(r)+1``.

The content of the array is linear in its seed and shifts down one cell per iteration: after
r iterations cell i holds coefficient ``i+r`` of ``sigma_r(x) D(x)``, D the seed polynomial and
``sigma_r`` the error-part locator (degree at most r). The low cells' discrepancies are the
coefficients ``e..N-1`` of Gamma*S (the Forney syndromes), so the recursion is the
Berlekamp-Massey recursion of sigma on them, and because of the Gamma seed the locator part
carries ``Lambda = sigma*Gamma`` (scaled): after R iterations ``lambda_j = delta_(2t+j)``,
``j = 0..2t``. The evaluator part holds coefficient ``j+R`` of ``sigma(x) Q(x)``, which is
coefficient ``N+j`` of ``Lambda(x) S(x)`` exactly: the coefficients of Gamma*S below e that Q
leaves out only reach degrees below ``N`` because ``deg sigma <= R``. So
``omega_j = delta_j``, ``j = 0..2t-1``, for every codeword, failing ones included. The two parts
never interfere: the seed of the evaluator part ends below cell N, its products with sigma
below cell ``N+R <= 2t+R``, and the locator part's content never moves into the evaluator
cells within R iterations. With ``3t+1`` cells the evaluator part would be only t cells: for
``v+e > t`` its top coefficients would land on the locator cells (in a scratch model of the
array, not part of the repository, 263 of 400 random RS(255,223) codewords had a wrong locator
or evaluator with the locator seed at cell ``t+R``, none with it at ``2t+R``).

The counter here is ``k = r - 2L`` of the error part and starts at 0. The specification's
"step counter from -e" is the same counter written for the errata length ``L+e`` and the
global step ``r+e``: ``(r+e) - 2(L+e)`` starts at ``-e``, and the swap test is then "at least
``-e``". The errata BM length is ``L+e``.

Special seeds, so that every non-overflow codeword runs at least one iteration and the result
is always the value the last iteration writes:

* e = 0 (R = N): iteration 0 runs in the load cycle on the input (below); N-1 follow.
* e = N (R = 0): the seed is loaded one cell up (cell 0 zero, Gamma_2t, for e = 2t, in a
  register above cell 4t) and one iteration with ``delta_0 = 0`` and ``gamma = 1`` shifts it
  back; ``lambda = Gamma``, ``omega`` the coefficients ``N..2N-1`` of Gamma*S.
* Overflow (``overflow`` set or ``n_era > n-k``): a 1 in cell ``2t+1``, one iteration:
  ``lambda = 1``, ``omega = 0``, degree 0, ``fail = 0``, ``overflow = 1`` (the erasure
  overflow is its reason); the Chien search treats it as uncorrectable.

Degree and failure
------------------

``lam_deg`` is the degree of the output locator. ``fail`` is set when the locator's degree
differs from its BM length ``L+e`` or ``2(L+e) - e = 2L + e > N``; after the R iterations
``k = R - 2L``, so the second test is the sign of the final ``k``.

The last iteration writes ``lambda_j = gamma A_j + delta_0 B_j`` with ``A_j = delta_(2t+1+j)``,
``B_j = theta_(2t+j)`` and ``gamma != 0``. The solver keeps nonzero flags of the locator cells'
``delta`` (registered with every write) and ``theta`` (theta takes ``delta_(i+1)`` on a swap,
so its flags take the delta flags one cell up) and predicts, from registers only, the leading
one of ``A or (delta_0 != 0 and B)``. That is the degree exactly unless both terms are nonzero
at the predicted top (a tie: the sum may cancel). A tie needs ``delta_0 != 0`` in the last
iteration, which a codeword with ``2v+e < N`` never has (its discrepancies are zero from
iteration 2v on); at full capacity (``2v+e = N``, then ``2L = R``) and beyond it a tie is
common. Then the solver raises ``out_hazard`` and the bank, in the cycle after it took the
result, computes degree and failure again from the registered locator (nonzero flags, leading
one, one-hot test against ``L+e``; no multiplier) before it shows the result. A correctable
codeword never cancels, but the bank cannot know that without the test, so such codewords take
one cycle more. The final length and counter for the test (swap or not in the last iteration)
come from registers and the swap decision (``delta_0`` and ``k``).

Pipeline and latency
--------------------

Counted from the bank's input handshake cycle (cycle 0) to the first cycle with the bank's
``out.valid``, the output register being free (measured in the unit bench, isolated
codewords):

=============================  ===============================================================
codeword                       latency (cycles)
=============================  ===============================================================
e = 0                          N (RS(255,239): 16); N+1 with a hazard (only for 2v >= N:
                               8 errors or more)
0 < e < N                      R+1 = N-e+1; R+2 with a hazard (only for 2v+e >= N)
e = N                          2
overflow (e > N)               2
=============================  ===============================================================

Cycle by cycle, e = 0: the array, counters and flags load at the end of cycle 0 with the
values of iteration 0; iterations 1..N-1 run in cycles 1..N-1; in cycle N-1 the values the last
iteration writes go through the bank's one-hot collect multiplexer into the output register;
``out.valid`` from cycle N. e > 0: the seed loads at the end of cycle 0 (no multiplier: the
load has the barrel shifter of Gamma), iterations in cycles 1..R, ``out.valid`` from R+1.

The latency decreases with e; it never exceeds the e = 0 figure. Against the architecture's
budget for RS(255,239) (the solver stage from its load to the Chien start values, n-k = 16
cycles from the input handshake to the result): met for every codeword below full capacity,
one cycle over (17) for a codeword whose last iteration has a tie at the locator's top (in the
bench, the isolated 8-error codewords). Figures from ``unit_kes_enterprise``
(``KesFullRateTest``, isolated, v = 0 and v = floor((N-e)/2) for every e): RS(255,239): e=0:
16/17, e=1: 16, e=2: 15/16, e=3: 14, ..., e=14: 3/4, e=15: 2, e=16: 2; RS(528,514): e=0:
14/15, e=1: 14, ..., e=13: 2, e=14: 2.

The last iteration runs only in a cycle for which the bank has promised the take; otherwise the
array waits before it (the promise needs the output register empty one cycle ahead, so a result
whose output register is only freed in a cycle leaves one cycle later than it could).

Initiation interval: a solver takes its next codeword in the cycle its last iteration runs
(``in.ready`` is high in that cycle when the promise was given), so its interval equals the
latency minus one: N for e = 0 (the next codeword then loads without the first iteration in the
load cycle, the multipliers being busy: N iterations after the load), R+1 for e > 0. With two
solvers in rotation a codeword every B = 16 cycles is taken without a bubble at n-k = 16 and at
n-k = 2*T_MAX = 32 for every e (measured in ``KesFullRateTest`` for RS(255,239) and
RS(255,223): batches of t errors, e = n-k, random errata and the worst case e = 1 with the BM
length reaching n-k-e, no codeword taken late). A solver whose promise does not come holds its
second-to-last state; with strict rotation that costs no throughput, because results leave in
dispatch order anyway.

Stage contents (timing at 500 MHz): the iteration is one variable multiplier pair and a
two-input XOR per cell; the nonzero flags of the locator cells add a 10-input OR behind it into
flag registers. The last iteration's values go to the bank's output register through the
one-hot collect AND-OR (two inputs in the enterprise bank) and the register enable, the same
depth as the cell's own load and enable multiplexers plus that AND-OR; the degree and failure
predictions are OR trees and one-hot tests on registered flags and the swap decision (a zero
test of the registered ``delta_0`` and the sign of ``k``). The load cycle of an e = 0 codeword
is the second multiplier of the evaluator cells (``Q_0 Q_i``, operands selected by the idle
state register), a two-input XOR and the load multiplexers; for e > 0 it is multiplexers only
(profile lookup, a 6-bit subtraction, the barrel shifter of Gamma by R). The bank's correction
cycle is zero tests, a leading-one detector and a one-hot test on its registers. None of these
paths has been through synthesis or static timing yet.

State
-----

* Array: ``delta``, ``theta`` per cell (2(4t+1) symbols); the register above cell 4t;
  ``gamma``; ``k`` (signed, 7 bits); L; L+e; iteration index; iterations left.
* Result: nonzero flags of the locator cells' ``delta`` and ``theta``; codeword attributes
  (field, e, overflow, context); the promise register.
* Bank: output register (locator, evaluator, degree, erasure count, fail, overflow, context),
  its full, shown (``out.valid``) and pending flags and the pending length and counter flag,
  dispatch and collect pointers, ``in.ready``.
* Control (reset): solver state (``ST_IDLE``, ``ST_BM``), ``in.ready``, iterations left,
  promise, counters, the bank's pointers, ``in.ready`` and output flags. Datapath registers
  have enables and no reset; every one is written in the input transfer or before it is read.

Hazards and ordering
--------------------

* A new codeword loads in the cycle the previous one's last iteration runs: the load has
  priority over the iteration in every register, and the bank's output register takes the
  last iteration's values at the same edge.
* The e = 0 first iteration uses the evaluator cells' multipliers only while the solver is idle
  (state register); a codeword taken in a last-iteration cycle loads its plain seed instead.
* The bank dispatches codeword c to solver ``c mod N_SOLVERS`` and moves results into the
  output register in the same order; the collect pointer advances when a result moves in. The
  promise goes to the solver that is the collect solver in the next cycle, only when the output
  register is then empty, so at most one solver holds it.
* n-k and the field are sampled at the input transfer; the profile is locked while the
  codeword is in flight.

Parameters
----------

* ``T_MAX >= 1`` (``2*T_MAX`` must fit ``CNT_W``), ``N_PROFILES`` 1..8, ``N_SOLVERS >= 1``;
  checked at elaboration with ``$fatal``.
* Array cells ``4*T_MAX+1``; final locator at cells ``2*T_MAX..4*T_MAX``; evaluator cells
  ``0..2*T_MAX-1``.

Resources
---------

============================  ===================  ==========  ======
block (per solver)            variable multipliers enterprise  boot
============================  ===================  ==========  ======
RiBM array, 4t+1 cells        2(4t+1) - 1          129         33
============================  ===================  ==========  ======

The last cell's ``gamma * delta_(4t+1)`` product has a constant operand (1; its input is the
register above the array, nonzero only for R = 0, which runs with ``gamma = 1``). The enterprise
bank has 258 multipliers for two solvers, against 322 for the earlier structure (a 3t+1-cell
array with a plain-syndrome division and a serial evaluator). No register count has been taken
from an elaboration of this version.

Verification
------------

Run for this unit: Verilator ``-Wall`` lint and slang through ``make lint`` (``ers_top`` in both
shipped configurations) and Verilator ``-Wall`` with the bank as top: no warning in the
solver's files. Verible format check.

The unit bench (``dv/unit/kes``; benches ``unit_kes_enterprise`` and ``unit_kes_boot``, fixed
seeds, assertions bound; expected locator and evaluator from the Python model's field
arithmetic and errata positions, the verdict of beyond-capacity cases from the model's
erasure-seeded Berlekamp-Massey; the solver input Q is formed by the bench from the model's
syndromes and erasure locator): random, capacity-edge (2v+e = n-k and n-k+1 for every e),
directed, every-e (every e from the punctured count to n-k on every profile, a random, an
at-capacity and a beyond-capacity case each, back to back with random stalls on both sides),
full-rate and reset-under-traffic tests; 6 of 6 tests pass in each configuration. The
full-rate test fails a codeword that is slower than the latency table above, and one that is
not taken in the cycle it is offered at one per B cycles for the shipped profiles and for any
profile with n-k = 2*T_MAX and B * N_SOLVERS >= n-k.

At the top level (``top_enterprise_perf``, with the Chien search, codeword buffer and write
path as they are): RS(255,239) decode latency from the last data R handshake to the first W
handshake of its codeword 51 cycles for an isolated codeword (53 with the earlier solver), worst
of a 64-codeword job 73 (queueing behind the write port, not in the solver); decode input
16.0 bytes per cycle, AXI read busy 100%. ``top_boot_traffic``: 9 of 10 tests pass, the one
failure being the listed known failure ``MultiQueueTest`` (queue arbitration, not this unit).
``top_enterprise_traffic``: 9 of 10 pass, the same known failure. The top-level decode bench
of errors and erasures, puncturing, combine-and-decode, GF(2^10) profiles, paired solvers at
n-k = 2*T_MAX with the write channel stalled, and random profiles (``top_boot_decode`` and
``top_enterprise_decode``, tests written separately from this unit and run against it): 6 of 6
pass in each. ``make elab`` (Yosys, both configurations): no error or warning.

Not run: synthesis and static timing, formal proofs, coverage.
