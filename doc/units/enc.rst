Encoder (ers_enc)
=================

Function
--------

P-parallel systematic encoder with a run-time generator and parity puncturing. It takes the
packer's encode framing (front pad of ``(-k) mod P`` lanes with ``lane_vld = 0``, then the ``k``
message symbols) and emits the message beats unchanged, followed by ``ceil((n-k)/P)`` parity
beats, highest parity position first; the ``p`` punctured symbols and the lanes past ``n-k``
have ``lane_vld = 0``.

Algorithm
---------

The remainder is kept left-aligned in ``2*T_MAX`` symbols: ``R = x^D r(x)``, ``D = 2*T_MAX-(n-k)``,
so that the structure does not depend on ``n-k``. With ``G(x) = x^D g(x)`` (monic, degree
``2*T_MAX``) one beat of ``P`` message symbols ``M(x)`` (lane 0 the highest degree) updates

``R' = (R x^P + M x^(2*T_MAX)) mod G = (R x^P)_low + sum_q u_q C_q``

with ``u_q = m_(P-1-q) + R_(2*T_MAX+q-P)`` the symbol that reaches degree ``2*T_MAX+q`` and
``C_q = x^(2*T_MAX+q) mod G``. Leading pad zeros do not change the remainder. After the last
message beat ``R`` holds the parity ``x^D (m(x) x^(n-k) mod g)``, read from the top.

Coefficient matrix
------------------

``ers_enc_coef`` computes ``C`` (``P x 2*T_MAX`` symbols) from the profile's generator: load
``g``, shift it up ``D`` times (one position a cycle), then ``C_(q+1) = x C_q mod G`` one row a
cycle with ``2*T_MAX`` variable multipliers: ``D + P + 1`` cycles. The matrix is cached with its
profile index; a codeword of another profile stalls the input while it is recomputed, and any
cycle in which the cached profile is not valid (a field write or a new commit) drops the cache.

Output framing at P >= 2*T_MAX
------------------------------

When ``P >= 2*T_MAX`` (the wide configuration, P = 32, T_MAX = 16) the parity of every code fits
in one beat, and a beat of its own would cost a cycle per codeword: RS(255,239) has 8 message
beats (front pad 17) and 16 parity symbols, so 9 output beats and at most 255/9 = 28.3 bytes a
cycle, below the wide encode target of 30. In this case (generate branch ``g_tail``; the
enterprise and boot logic is the ``g_beats`` branch, unchanged) the output has the decode
framing: front pad ``z = (-n) mod P``, then the ``n`` positions, ``(n+z)/P`` beats. Message
symbol ``s`` moves from input lane ``(-k) mod P + s`` of the stream to output lane ``z + s``,
``sh = (-(n-k)) mod P`` lanes up: every input beat is rotated up by ``sh`` lanes (a barrel
rotator on the registered input, before the stage register); its lanes from ``sh`` up complete
the output beat with the carry of the previous beat below ``sh``, and its lanes below ``sh``
are the carry into the next one. After the last message beat one beat is left: the last carry
and the ``n-k`` parity symbols in lanes ``sh`` to ``P-1``, highest position first, the ``p``
punctured ones with ``lane_vld = 0`` (with ``n-k = P``, ``sh = 0`` and it is a beat of parity
only, as in the other branch). When ``z + n-k < P`` the rotated first beat of a codeword holds
pad lanes only: it is taken with no output, in the cycle in which the previous codeword's last
beat goes out (the one input beat that may be taken beside a parity beat), and the next output
beat carries ``sof``. ``sh``, that condition and the lane mask are registers of the loaded
profile, taken while its matrix is not loaded.

=====================  ============  ============  ==========================
code at P = 32         input beats   output beats  cycles per codeword
=====================  ============  ============  ==========================
RS(255,239)            8 (pad 17)    8 (pad 1)     8 (first beat no output)
RS(255,223)            7 (pad 1)     8 (pad 1)     8
RS(528,514), GF(2^10)  17 (pad 30)   17 (pad 16)   17 (first beat no output)
=====================  ============  ============  ==========================

The byte packer takes the beats as before: it drops the lanes with ``lane_vld = 0`` and needs
contiguous valid lanes, pad first and punctured or unused lanes last, which the decode framing
has.

What was run: the encoder alone at P = 32, T_MAX = 16 in Verilator (with ``ers_enc_chk`` and
the valid/ready checkers bound), by a directed check outside the repository: six codewords back
to back of each of RS(255,239) (also with 2 punctured symbols), RS(255,223), RS(255,247),
RS(200,190) with 3 punctured, RS(100,98) with 1, RS(64,32), RS(40,30), RS(33,1) and RS(21,5) in
GF(2^8), random messages, the output's valid lanes compared with the message and the parity of
a serial LFSR over ``g(x)`` in the check, ``sof``/``eof`` framing checked; all passed, and
RS(255,239) and RS(255,223) took 48 cycles from the first to the last output beat for six
codewords (8 a codeword). The top-level encode tests at the wide set were not run on this
RTL (the suite's encode throughput test still names the enterprise configuration).

Pipeline and timing
-------------------

One stage per beat: the XOR forming ``u_q``, one variable multiply, an XOR tree of ``P+1``
terms into the remainder register. The output goes through a stage register and a skid buffer,
so ``in.ready`` comes from registers and the input beat's profile (in ``g_tail`` also its
``sof`` and ``eof``), never from ``out.ready``. Latency two cycles; the parity beats follow the last
message beat, and the next message is taken as soon as they have left the stage register.
RS(255,239) at P = 16: 15 message beats in, 16 beats out per codeword.

At P = 32 (wide) the step is the same stage with a 33-term XOR tree; the RTL is not pipelined
further. ``make synth CONFIG=wide UNIT=ers_enc SYN_JOBS=1`` (before placement, slow corner, the
encoder before the ``g_tail`` output branch; the LFSR step, the matrix and the coefficient engine
are the same in both): 135,857 cells, 17,806.9 um2 (coefficient engine with the matrix
registers 63,076 cells, the LFSR step and output stage 72,368, skid buffer 413). Worst setup
slack +402.9 ps, on the port-to-port path ``in.ctx`` to ``in.ready`` (profile compare), timed
with the unit run's external delays at both ends; the LFSR step, from the message input
through the feed XOR, a variable multiply and the XOR tree into the remainder register,
+492.8 ps with the 600 ps input delay (no path from the remainder register is among the 20
worst). Hold +52.3 ps at the slow corner and +0.3 ps at the fast corner.

Resources
---------

``P x 2*T_MAX`` variable multipliers in the LFSR step (512 at the enterprise set, 1,024 at the
wide set), ``2*T_MAX`` in the coefficient engine, and the ``P x 2*T_MAX`` matrix registers
(10,240 bits at the wide set). The ``g_tail`` branch adds two barrel rotators of ``P`` lanes
(message and parity), the carry and the finished codeword's carry (``P`` lanes each).
