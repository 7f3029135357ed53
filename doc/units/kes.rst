Key-equation solver (ers_kes, ers_kes_bank)
============================================

Function
--------

The solver turns the modified syndromes of one codeword into its errata locator and its
high-order errata evaluator. It is an erasure-seeded RiBM systolic array (the reformulated
inversionless Berlekamp-Massey algorithm of "VLSI Architectures for Forward Error-Control
Decoders: RS Decoder Architectures", the family of the ePIBMA of "Design and Implementation of
100 Gbps Reed-Solomon Decoders", section 3.1.3.1) with ``3t+1`` processing elements for
``t = T_MAX``, one iteration per cycle. For a codeword with erasures two small arrays beside it
recover the plain syndromes and form the evaluator from them, because the array only sees the
modified syndromes.

``ers_kes_bank`` holds ``N_SOLVERS`` solvers (two in the enterprise configuration, one in
boot), uses them in strict rotation, so results leave in arrival order, and owns the output
register that all of them write.

Files: ``rtl/kes/ers_kes_bank.sv`` (bank, output register), ``ers_kes.sv`` (one solver: load,
control, result), ``ers_kes_pe.sv`` (processing element), ``ers_kes_div.sv`` (plain-syndrome
recovery by systolic polynomial long division: multipliers and XORs, no divide operator),
``ers_kes_eval.sv`` (evaluator). Checkers: ``dv/sva/ers_kes_chk.sv``, bound with the protocol,
one-hot and ready checkers by ``dv/sva/ers_kes_bind.sv``. Compile order: ``ers_kes_pe.sv``,
``ers_kes_div.sv``, ``ers_kes_eval.sv``, ``ers_kes.sv``, ``ers_kes_bank.sv``, after the common
interfaces.

Interfaces
----------

==========  ===============  ==================================================================
port        interface        use
==========  ===============  ==================================================================
in          ers_kes_if.dst   ``tsyn`` = T = S*Gamma mod x^(n-k) (zero above n-k-1), ``gamma``
                             = Gamma (degree e, ``gamma[0] = 1``), ``n_era`` = e, ``overflow``
                             (e > n-k), ``ctx``; one codeword per transfer
prof        ers_prof_if.user ``nk[ctx.prof]`` (n-k, 2..2*T_MAX, odd allowed) and
                             ``cfg[ctx.prof].field``, sampled in the input transfer
out         ers_loc_if.src   ``lambda`` (errata locator, coefficients 0..2*T_MAX),
                             ``omega`` (``omega[j]`` = coefficient (n-k)+j of lambda(x)*S(x),
                             S the plain syndromes), one common scale factor; ``lam_deg``,
                             ``n_era``, ``fail``, ``overflow``, ``ctx``
==========  ===============  ==================================================================

The bank's ``in.ready`` is a register: it takes the next value of the dispatch solver's
``in.ready`` register (each solver exports that value as ``in_ready_next``), so it equals the
dispatch solver's ``in.ready`` in every cycle (asserted) without a multiplexer behind the flop.
The bank's ``out`` is its output register. ``out.ready`` only reaches next-state logic (the
output register's enable and the solvers' state), never ``in.ready`` within a cycle.

Inside the bank each solver's ``out`` is a result port: ``valid`` is decoded from the solver's
state register, the payload comes from the array registers, the registered nonzero flags and,
for e > 0, the evaluator's last step, and all of it holds while ``valid`` is high and ``ready``
low (checked with the valid/ready checker). ``ready`` is the bank's grant: the solver is the
collect solver and the output register is free.

Algorithm
---------

Notation: N = n-k, e erasures, R = N-e iterations, t = T_MAX. Polynomials are lowest degree
first; cell i of the array holds ``delta_i`` and ``theta_i``.

Erasure-seeded initialization:

* ``delta_i(0) = theta_i(0) = T_(i+e)`` for ``i < R`` (the modified syndromes shifted down by
  e, the Forney syndromes);
* ``delta_i(0) = theta_i(0) = Gamma_j`` at ``i = t+R+j``, ``j = 0..e`` (locator and scratch
  parts seeded by Gamma, top coefficient at cell ``t+N <= 3t``); zero elsewhere;
* ``gamma(0) = 1``, step counter ``k(0) = 0``, error-part length ``L(0) = 0``.

Iteration ``r = 0..R-1`` (RiBM, ``delta_(3t+1) = 0``):

* ``delta_i(r+1) = gamma(r) delta_(i+1)(r) + delta_0(r) theta_i(r)``, every cell;
* if ``delta_0(r) != 0`` and ``k(r) >= 0``: ``theta_i(r+1) = delta_(i+1)(r)``,
  ``gamma(r+1) = delta_0(r)``, ``k(r+1) = -k(r)-1``, ``L(r+1) = r+1-L(r)``;
* else ``theta(r+1) = theta(r)``, ``gamma`` kept, ``k(r+1) = k(r)+1``.

The array runs the Berlekamp-Massey recursion of the error locator sigma on the R Forney
syndromes ``T_e..T_(N-1)``, and because the content is linear in the seed it carries
``Lambda = sigma*Gamma`` (scaled) at the locator part: after R iterations
``lambda_j = delta_(t+j)``, ``j = 0..2t``. The counter here is ``k = r - 2L`` of the error part
and starts at 0. The specification's "step counter from -e" is the same counter written for the
errata length ``L+e`` and the global step ``r+e``: ``(r+e) - 2(L+e)`` starts at ``-e``, and the
swap test is then "at least ``-e``" (Blahut's ``2L <= r + e``). A counter started at ``-e`` with
the test ``k >= 0`` is wrong: in a scratch model of the array (not part of the repository) it
gave a degree failure for 147 of 280 random decodable codewords. The errata BM length is
``L+e``.

What the array produces in its low cells is ``W_j = coefficient N+j of sigma(x) T(x)``. For
e = 0 (sigma = Lambda, T = S) that is the required evaluator. For e > 0 it is not:
``Gamma S = T + x^N H`` with H the e coefficients of ``Gamma S`` at degree N and above, which
depend on the plain syndromes; the required evaluator is ``W + sigma H``. H cannot be formed
from T and Gamma without the division ``S = T / Gamma`` (N sequential steps), and the array
cannot hold both Lambda (up to v+e+1 coefficients) and the full evaluator (up to v+e) in
``3t+1`` cells when e is large. The solver therefore forms the evaluator of an erasure codeword
outside the array:

* ``ers_kes_div`` divides T by Gamma, one quotient symbol per cycle, from the load on:
  ``rem_i <- rem_(i+1) + rem_0 Gamma_(i+1)``, ``rem_0`` after j steps is ``S_j``, stored.
* ``ers_kes_eval`` runs Horner over the plain syndromes after the iterations:
  ``acc_i <- acc_(i+1) + s lambda_(i+1)`` with ``s = S_m0, ..., S_(N-1)``; terms below degree 0
  fall off, so the result is exactly ``omega[j] = coefficient N+j of lambda(x) S(x)`` whenever
  ``m0 <= N - deg(lambda)``. The solver uses ``m0 = R - max(L, 1)``, i.e. ``N - m0 = L + e``
  steps (one more when L = 0), since ``deg(lambda) <= L+e`` for a Berlekamp-Massey locator.

The evaluator uses the output locator itself, so omega is exact for every e > 0 codeword,
failing ones included. For e = 0 the output evaluator is the array's ``delta_0..delta_(t-1)``,
exact whenever ``L <= t``; with ``L > t`` (only possible for n-k > t, and always a degree
failure) the two parts of the array overlap and neither lambda nor omega is meaningful.

Pipeline and latency
--------------------

Counted from the bank's input handshake cycle (cycle 0) to the first cycle with the bank's
``out.valid``, the output register being free:

=============================  =====================================================
codeword                       latency (cycles)
=============================  =====================================================
e = 0                          N + 2 (RS(255,239): 18)
0 < e < N                      N + max(L, 1) + 1, L = errors found; at most
                               N + floor((N-e)/2) + 1 when correctable, 2N - e + 1
                               in the worst (failing) case
e = N                          N + 2
overflow (e > N)               2
=============================  =====================================================

Cycle by cycle, e = 0: the array, the counters and the attributes load at the end of cycle 0;
iteration r runs in cycle r+1; in cycle N+1 the solver offers its result (locator and
evaluator from the array, degree and failure from the nonzero flags registered by the last
iteration) and the bank's output register takes it; ``out.valid`` from cycle N+2.

e > 0: the division runs in cycles 1..N-1 beside the iterations (cycles 1..R). In the last
iteration cycle the first evaluator syndrome ``S_m0`` is read (both candidates for m0 are
registers; the last iteration's swap picks one) and the accumulator cleared; the N - m0
evaluator steps follow, one per cycle, the last one offered as the result and taken into the
output register from the accumulator's next value. e = N (no iteration): one cycle to read
``S_0``, then N steps.

Against the architecture's latency budget for RS(255,239) (solver loaded by cycle 6,
iterations done by cycle 22, Chien start values by cycle 23): a handshake in cycle 5 loads the
array by cycle 6 and ends the iterations by cycle 22, but ``out.valid`` rises in cycle 23, so
the start values are ready by cycle 24, one cycle after the budget's line. That cycle is the
degree and failure test (leading-one detector on the flags of the last iteration), which does
not fit behind the last iteration's multipliers within one stage.

The unit bench's budget of (n-k)-e+2 cycles is met for e = 0. It cannot be met with the
plain-syndrome evaluator for large e: with e = N there is no iteration and the evaluator is H,
the high part of Gamma*S, which needs the N-step division of T by Gamma. The extra cycles are
the evaluator's L+e steps after the iterations.

Initiation interval: a solver goes idle in the cycle its result is in the output register and
takes its next codeword from then on, so its interval equals the latency: 18 cycles for
RS(255,239) hard decoding, at most 32 for RS(255,239) with any e >= 1 (the worst case, L = R
with e = 1, is 2N-e+1 = 32). With two solvers in rotation an RS(255,239) codeword every 16
cycles is therefore taken without a bubble for every e, failing codewords included, as long as
the Chien search takes the results. A solver whose result waits for its turn or for the output
register holds it and takes no new codeword; with strict rotation that costs no throughput,
because results leave in dispatch order anyway.

Stage contents (timing at 500 MHz): the iteration is one variable multiplier pair and a
two-input XOR per cell (the multiplier's own AND and XOR trees); the nonzero flags of the
locator cells add a 10-input OR behind it. The division and the evaluator are one multiplier and
one XOR per cell; the evaluator's last step adds the result multiplexer (state, then the bank's
one-hot collect selection) before the output register. The load cycle is multiplexers only: the
profile lookup, a 6-bit subtraction (R), the seed offset t+R and two symbol-granular barrel
shifters (T down by e, Gamma up by t+R). The result cycle is OR trees on registered flags
(leading-one detector, the flag at the registered length L+e) and the sign of the registered
step counter, then the bank's selection. None of these paths has been through synthesis or
static timing yet.

State
-----

* Array: ``delta``, ``theta`` per cell (2(3t+1) symbols); ``gamma``; ``k`` (signed, 7 bits);
  L; L+e; iteration index; the first-syndrome candidate ``m0_keep = R - max(L,1)`` (kept with
  every swap: ``R - (r+1-L)``).
* Division: remainder (2t symbols), ``Gamma_1..Gamma_(2t-1)``, the plain syndrome store (2t
  symbols), step counter, write index.
* Evaluator: accumulator (2t symbols), current syndrome, read index, steps left.
* Result: nonzero flags of the locator cells (registered with every iteration); codeword
  attributes (field, n-k, e, R, context).
* Bank: output register (locator, evaluator, degree, erasure count, fail, overflow, context,
  valid), dispatch and collect pointers, ``in.ready``.
* Control (reset): solver state (``ST_IDLE``, ``ST_BM``, ``ST_BM_DONE``, ``ST_EV_START``,
  ``ST_EVAL``, ``ST_OVF``), ``in.ready``, counters, the bank's pointers, ``in.ready`` and output
  valid. Datapath registers have enables and no reset; every one is written in the input
  transfer or before it is read.

Degree failure
--------------

``lam_deg`` is the degree of the output locator. ``fail`` is set when the locator's degree
differs from its BM length ``L+e`` (coefficient ``L+e`` zero or a nonzero coefficient above it)
or ``2(L+e) - e = 2L + e > N``. After the R iterations ``k = R - 2L``, so the second test is the
sign of ``k``. An overflow codeword (``overflow`` set, or ``n_era > n-k``) skips the iterations:
it is offered in the cycle after its handshake with ``overflow = 1``, ``lambda = 1``,
``omega = 0``, ``lam_deg = 0`` and ``fail = 0`` (the erasure overflow is its reason); the Chien
search treats it as uncorrectable.

Hazards and ordering
--------------------

* The evaluator reads ``S_m`` only after the division stored it: ``m0 <= R-1`` and step j of
  the evaluator reads ``S_(m0+j)`` in cycle ``R+j``, while the division stores ``S_m`` at the
  end of cycle m. The bound checker asserts it.
* The division ends in cycle N-1, before the solver can go idle (its last evaluator step is in
  cycle ``R + N - m0 >= N``); asserted.
* The array holds while the evaluator runs (its locator cells are the evaluator's operand) and
  while a finished result waits to be taken; the last evaluator step waits the same way.
  Nothing else stalls.
* The bank dispatches codeword c to solver ``c mod N_SOLVERS`` and moves results into the
  output register in the same order; the collect pointer advances when a result moves in.
* n-k and the field are sampled at the input transfer; the profile is locked while the
  codeword is in flight.

Parameters
----------

* ``T_MAX >= 1`` (``2*T_MAX`` must fit ``CNT_W``), ``N_PROFILES`` 1..8, ``N_SOLVERS >= 1``;
  checked at elaboration with ``$fatal``.
* Array cells ``3*T_MAX+1``; final locator at cells ``T_MAX..3*T_MAX``; low evaluator cells
  ``0..T_MAX-1``.

Resources
---------

============================  ===================  ==========  ======
block (per solver)            variable multipliers enterprise  boot
============================  ===================  ==========  ======
RiBM array, 3t+1 cells        2(3t+1)              98          26
division T / Gamma            2t-1                 31          7
evaluator                     2t                   32          8
total                                              161         41
============================  ===================  ==========  ======

The last cell's ``gamma * delta_(3t+1)`` product has a zero operand and folds away. The
enterprise bank has 322 multipliers for two solvers. Registers: a Yosys elaboration of the
enterprise bank (two solvers) counts 5,504 flip-flops: about 2,400 per solver (980 in the
array, about 960 in the division, about 340 in the evaluator, the rest flags, attributes and
control) and 688 in the shared output register.

Verification
------------

Run for this unit: Verilator ``-Wall`` lint with the bank and with one solver as top
(``rtl/ers.f``; enterprise, boot and three-solver parameters) and with ``ers_top`` in both
shipped configurations, slang on the unit harness (enterprise, boot, three solvers,
``T_MAX = 1``) and on ``ers_top``: no warning in the solver's files (with the bank as top the
remaining warnings concern the undriven ports of a top-level interface and other units'
packages). Verible format check. Yosys elaboration of the bank in the enterprise and boot
parameter sets (``proc``, no latch, ``check -assert``) on a copy of the unit harness without
its checkers.

The unit bench (``dv/unit/kes``, written from the specification, separately from the RTL; benches
``unit_kes_enterprise`` and ``unit_kes_boot``, fixed seeds, assertions bound): random,
capacity-edge, directed, full-rate and reset-under-traffic tests, every result checked against
the model; 5 of 5 tests pass in each configuration. Its figures: isolated latency equal to the
table above (none over it; for e = 0 equal to the n-k-e+2 budget); the shipped profiles'
codewords offered every B cycles (RS(255,239) every 16, including the worst case e = 1 with the
BM length reaching n-k-e) are all taken in the cycle they are offered.

A scratch Python model of the array (not part of the repository) compared the verdict, BM
length and normalized locator with the model's erasure-seeded Berlekamp-Massey on 3,000 random
codewords, half of them beyond capacity, with no difference and no locator coefficient above
``L+e``, and checked that the sign of ``k`` after the iterations equals the test
``2L+e > n-k``.

Not run: synthesis and static timing, formal proofs, coverage.
