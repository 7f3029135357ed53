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

Pipeline and timing
-------------------

One stage per beat: the XOR forming ``u_q``, one variable multiply, an XOR tree of ``P+1``
terms into the remainder register. The output goes through a stage register and a skid buffer,
so ``in.ready`` comes from registers. Latency two cycles; the parity beats follow the last
message beat, and the next message is taken as soon as they have left the stage register.
RS(255,239) at P = 16: 15 message beats in, 16 beats out per codeword.

Resources
---------

``P x 2*T_MAX`` variable multipliers in the LFSR step (512 at the enterprise set), ``2*T_MAX`` in
the coefficient engine, and the ``P x 2*T_MAX`` matrix registers.
