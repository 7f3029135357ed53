Architecture
============

Etna-RS is a Reed-Solomon encode and decode engine for SSD and storage controllers. It runs
GF(2^8) and GF(2^10) codes chosen per job through a profile table, with up to 32 parity
symbols, decodes errors and erasures, handles shortened and parity-punctured codes, combines up
to three reads of one codeword, serves eight job queues in memory, and moves 16 symbols per
cycle. This chapter is the specification of the units, the interfaces between them, the
pipeline, ordering, flow control and errors. The memory formats and the register map have
chapters of their own; each unit's internals are in the unit chapters.

References: "Design and Implementation of 100 Gbps Reed-Solomon Decoders" (thesis, Politecnico
di Milano, 2016), chapters 3 and 4 (ePIBMA, eCSEE and peCSEE, the 16p-2s syndrome cell, the
delay RAM), and "VLSI Architectures for Forward Error-Control Decoders: RS Decoder
Architectures" (RiBM, Forney's formula, erasure decoding).

Configurations
--------------

One design, scaled by the parameters of ``ers_top``; three shipped parameter sets, each a file
list in ``rtl/cfg/``: enterprise and boot (release 1.0) and wide (next release).

====================================  ============  ============  ============
parameter                             enterprise    boot          wide
====================================  ============  ============  ============
``P`` symbols per cycle               16            4             32
``T_MAX`` (n-k up to 2*T_MAX)         16            4             16
fields                                both          both          both
``N_QUEUES``                          8             2             8
jobs in flight                        4             4             4
``N_SOLVERS`` key-equation solvers    2             1             4
``N_SLOTS`` codeword buffer slots     4             2             8
``AXI_DW`` AXI data width             128           32            256
``AXI_MAX_RD`` / ``AXI_MAX_WR``       16 / 8        4 / 4         16 / 8
``N_PROFILES``                        8             2             8
``TRACE_DEPTH``                       1024          16            1024
====================================  ============  ============  ============

Shipped profiles: enterprise and wide profile 0 is RS(255,239) in GF(2^8), profile 1 RS(528,514)
in GF(2^10); boot cannot hold t = 8 and ships RS(255,247) and RS(528,520). All have first
consecutive root 0 and no puncturing. The boot write-outstanding figure (4) and the job count
(4) are the specification's choice. Parameters are checked at elaboration.

Wide configuration (next release). Its figures are twice the enterprise ones (RS(255,239)
decode at 28 input bytes a cycle and more, encode at 30, RS(528,514) at 24, the three-read
combine at 9 output bytes a cycle, the same 48-cycle latency). RS(255,223) is 8 beats at
P = 32 and a t = 16 solver run takes 32 cycles, so four solvers keep one codeword every 8
cycles. Eight buffer slots cover a codeword's residence (its 8 fill beats, about 40 cycles of
pipeline and its 8 release rows) at one codeword every 8 cycles. A read burst is 16 beats of
32 bytes (512 bytes, split at 4 KB as in every configuration); 16 reads outstanding are
8 KB, twice the 4 KB that the R port takes at full rate over a 128-cycle memory read latency.

Fields
------

Symbols are 10 bits wide everywhere; GF(2^8) uses the low 8 bits. GF(2^8) has the primitive
polynomial 285 (x^8+x^4+x^3+x^2+1) of the reference documents; GF(2^10) uses x^10+x^3+1 (1033),
the polynomial used with RS(528,514); both are constants of ``ers_pkg`` that the Python model
reads. alpha = 2 in both fields. Every multiplier takes the field select.

A code is ``(field, n, k, fcr, p)``: ``n <= 2^m-1``, ``2 <= n-k <= 2*T_MAX``, ``p < n-k``
punctured parity symbols, first consecutive root ``fcr``. The generator is
``g(x) = prod_{j<n-k} (x - alpha^(fcr+j))``; codewords are systematic,
``c(x) = m(x) x^(n-k) + (m(x) x^(n-k) mod g(x))``; position ``n-1`` is the first message symbol;
punctured parity symbols are positions ``p-1..0``.

Clocks and resets
-----------------

* ``reg_clk`` (100 MHz): the AXI4-Lite subordinate and the interrupt outputs.
* ``core_clk`` (500 MHz): everything else, the AXI4 manager included.
* One active-low reset input per domain, each through ``ers_rst_sync`` of its domain; all flops
  use synchronous reset.
* Every register access crosses once, in ``ers_regs``: the request is held stable and
  qualified by a toggle through a two-flop synchronizer (``ers_cdc_handshake``), the response
  comes back the same way. All registers, doorbells included, live in the core domain.
  Interrupt levels cross back through ``ers_sync2``.

Units
-----

==============  ================  ============================================================
folder          top module        function
==============  ================  ============================================================
rtl/common      ers_pkg, cells    field constants, types, interfaces, FIFOs, skid buffers,
                                  arbiters, RAM / synchronizer / clock-gate wrappers
rtl/regs        ers_regs          AXI4-Lite subordinate, register file, CDC bridge, interrupts
rtl/qm          ers_qm            rings, descriptor prefetch, WRR, job table, retire table,
                                  completions, abort
rtl/dm          ers_dm            AXI4 read engine and reorder buffer, write engine and B
                                  tracking, output merge and byte packer, record gatherer
rtl/rc          ers_rc            three-copy combiner, byte-to-symbol gearbox, bitmap merge,
                                  zero fill, puncture reinsertion
rtl/prof        ers_prof          profile table, generator and alpha-power constants, lock
rtl/enc         ers_enc           P-parallel systematic LFSR, parity puncturing
rtl/syn         ers_syn           two-stage P-parallel Horner syndromes (16p-2s cell)
rtl/era         ers_era           erasure positions, erasure locator, modified syndromes
rtl/rbd         ers_rbd           rebuild path: reconstruction constants, value array
rtl/kes         ers_kes_bank      RiBM systolic solver, N_SOLVERS instances in rotation
rtl/csee        ers_csee          P-parallel Chien search, Forney magnitudes, root count
rtl/cbuf        ers_cbuf          codeword buffer, errata store, corrector, in-order release
rtl/dbg         ers_dbg           counters, histogram, trace, error injection, halt, readout
==============  ================  ============================================================

``ers_clk_gate``: integrated clock gate; ``clk_out`` follows ``clk`` while ``en`` or
``test_en`` was high at ``clk``'s last falling edge; no shipped configuration instantiates it.

Interfaces
----------

Units connect through SystemVerilog interfaces with modports (``rtl/common/ers_*_if.sv``);
``ers_top`` alone has flat ports. Every boundary is valid/ready with registered outputs; a unit
never depends combinationally on another unit's ready except through a skid buffer. The header
of each interface file is its specification.

===================  ====================================================================
interface            between
===================  ====================================================================
ers_regbus_if        register block to the units owning register ranges
ers_prof_if          profile unit to every datapath unit (tables per profile); lock pulses
ers_job_if           queue manager to packer (dispatched jobs); packer to output merge
ers_jobstat_if       queue manager: per-slot failed state
ers_rdcmd_if         queue manager to read engine (stream, slot, address, length)
ers_rddata_if        read engine to each stream's consumer
ers_rddone_if        read engine to queue manager, per command
ers_wrcmd_if         write commands of the three write channels
ers_wrdata_if        dense byte streams of the three write channels
ers_wrdone_if        write engine to queue manager, per command; write errors per burst
ers_evt_if           output merge to queue manager: last codeword of a job has passed
ers_sym_if           symbol stream (packer, syndrome, erasure, buffer, encoder, merge)
ers_synd_if          syndrome computer to erasure unit and rebuild unit (syndromes, erasure
                     count)
ers_kes_if           erasure unit to rebuild unit, rebuild unit to solver bank (``skip`` tokens)
ers_loc_if           solver bank to Chien search
ers_errata_if        Chien search and rebuild unit to buffer, error values per row
ers_dec_if           Chien search and rebuild unit to buffer, decision per codeword
ers_plist_if         packer to rebuild unit, erasure position list of a rebuild job
ers_jobfail_if       rebuild unit to queue manager: a job ends with a given status
ers_rec_if           buffer to record gatherer (and queue manager counters)
===================  ====================================================================

Decode framing
--------------

The symbol stream carries ``P`` lanes of 10 bits, a per-lane erasure flag, a per-lane valid
flag, first and last beat, and a codeword context (job slot, codeword index, profile, discard,
last codeword of the job). The packer front-pads each codeword with ``z = (-n) mod P`` zero
symbols, which lie in the shortened region and are flagged not valid, then the ``n-p``
transmitted symbols, then ``p`` zero placeholders for punctured parity flagged as erasures. A
codeword is ``B = (n+z)/P`` beats; lane ``l`` of beat ``b`` holds position
``i = n+z-1-b*P-l``. Leading zeros do not change the syndromes, so shortening costs no cycles.
RS(255,239) at P = 16: z = 1, B = 16.

Decode pipeline and latency budget
----------------------------------

Counted for RS(255,239) hard decoding from the core_clk cycle of the codeword's last data R
handshake; the requirement is at most 48 cycles to the W handshake carrying its first byte, for an
isolated codeword and for the worst codeword of a 64-codeword job. The design budgets 44 cycles
or fewer for the isolated codeword, so that the write port's arbitration has margin.

============================================================================  =============
stage                                                                         done by cycle
============================================================================  =============
read buffer, realign, pack, injection stage; last beat at the syndrome input  4
syndromes final (products and partial sums, then sum and accumulate)          6
erasure unit pass-through (e = 0); solver loaded                              7
n-k = 16 solver iterations, one per cycle                                     23
Chien start values (start offset applied)                                     24
decision scan: ``sigma`` at 2P positions per cycle, 8 pair rows               32
root count compared with the degree: decision offered                         34
first corrected row out of the corrector                                      37
output packing and write engine: first W handshake                            41
============================================================================  =============

Decision scan. The decision needs only the root count of the error locator ``sigma``, not the
errata values. Beside the value scan (``sigma``, ``Gamma`` and ``omega`` at ``P`` positions per
cycle, which fills the errata store row by row as before), the Chien search runs a decision scan
of ``sigma`` alone at ``2P`` positions per cycle: row registers of ``sigma``'s ``T_MAX+1``
coefficients loaded with the same start values, a constant row step ``alpha^(2jP)``, and ``2P``
lanes of constant multipliers and an XOR tree each (no variable multiplier), so that a codeword
of ``B`` rows is decided in ``ceil(B/2)`` pair rows. It follows every rule of the decision: only
valid positions count (the front pad lanes and, for odd ``B``, the second half of the last pair
row never count), punctured positions count, and a root of ``sigma`` on an erasure position is
not counted. The erasure flags come from the decode stream itself: a fourth branch of the decode
fork writes each beat's erasure flags into a flag FIFO of the Chien search (two rows per entry,
deep enough for every codeword that holds a buffer slot, so it never throttles the stream), and
the decision scan reads one entry, two rows of flags, per pair row. The root count is compared
with the degree in the cycle of the last pair row (the degree minus the partial count is formed
one cycle ahead). The decision is offered as soon as it is formed, independently of the errata
rows; the corrector releases the first row of a codeword once its decision and that row's
errata values are in, and each later row once its values are in.

Read pacing. The write port is the engine's narrowest point (a codeword's data and its status
record take more W beats than its data take R beats). Copy-0 read bursts are held at the read
scheduler while the bytes between the read scheduler and the write port reach a limit of a few
codewords of the job being read. The count cannot drift: it is kept per job slot, rises by the
bytes of each copy-0 burst granted and falls by the data bytes of each W beat of that slot (the
strobed bytes), never below zero; a slot's count is cleared when its job is dispatched and held
at zero while its job has failed. There is no idle timeout. A hold never outlasts the data ahead
of it: every byte counted belongs to a codeword whose earlier bytes are all granted, so the
count falls below the limit once those codewords are written, and the limit exceeds one
codeword of the job being read. Encode jobs write more bytes than they read, so their bytes
inside the engine stay few; their copy-0 bytes still in memory count like a decode job's, so at
a long memory read latency they reach the limit, and the allowance below covers them.

Read-ahead allowance. Bytes granted but still in memory count against the limit, so at a memory
read latency of ``L`` cycles a limit of a few codewords alone would give up the read rate. The
limit of the job being read is therefore ``K`` codewords of its input bytes (``K`` = 3.5 up to
128-bit data, 6.75 at 256 bits, chosen with RS(255,239), n-k = 16), plus for a job other than
encode whose n-k exceeds 16 the bytes that the R port takes in its n-k-16 further solver
iterations
(``(n-k-16) x AXI_DW/8``; a codeword of more parity is that many cycles longer in the
pipeline), plus an allowance:
the bytes that the R port takes at full rate over the memory's read latency, ``L x AXI_DW/8``,
capped at what ``AXI_MAX_RD`` bursts of 16 beats hold (``AXI_MAX_RD x 16 x AXI_DW/8`` bytes).
``L`` is measured in hardware on copy-0 bursts, from the AR handshake to the burst's first R
beat, with no divider and no averaging. A burst whose first beat follows an idle R cycle gives
the memory's latency and sets ``L`` (up or down). A burst still waiting for its first beat while
R carries nothing waits for the memory alone, so its age raises ``L`` as it grows: a slower memory
raises the allowance cycle by cycle from the first burst that waits longer, before that burst's
data arrive, so the reads of the job being read keep pace with the R port over the new latency.
A burst that waited behind others on R took at least the memory's latency, so it lowers ``L``
when it took less and never raises it: while R is saturated a faster memory still lowers ``L``
burst by burst, and an allowance above the memory's latency does not outlast the bursts that it
lets wait in memory.
Register ``PACE_STATUS`` reads the measured latency and the allowance in use;
``PACE_CTRL.FIXED`` replaces the measured allowance with ``PACE_CTRL.BYTES`` (capped the same
way; a fixed 0 is the limit without an allowance). The count itself is unchanged. The
specification's decode figures hold at any memory latency that ``AXI_MAX_RD`` bursts can cover,
and are measured at read latencies of 2, 64, 128 and 192 cycles (192 is missed: known-issues
list).

A status-record burst never delays a data burst whose first beat is ready:
its AW is not issued ahead of a data AW that can go.

Codewords of a failed job. From the cycle its job fails (``ers_jobstat_if.failed`` of its
slot), a codeword is discarded wherever its context is consumed, whether or not its packer
flagged it ``discard``:

* decision: a codeword whose decision is taken by the codeword buffer (the ``ers_dec_if``
  handshake) while its slot has failed, or that carries ``discard``, is a discarded codeword.
  The monitor counts it in ``CW_DISCARDED`` only (not in ``CW_DECODED``, the histogram, the
  erasure or uncorrectable counters), traces its decision event with reason ``DISCARDED``, never
  halts on it, and its status record carries reason ``UNC_DISCARDED``;
* release: a codeword whose slot has failed when its release starts, or that was discarded at
  its decision, is released without output (one empty beat), so it takes no write-port time;
* record gatherer: a record whose slot has failed, or with reason ``UNC_DISCARDED``, is
  dropped (nothing is written for a failed job); the queue manager's counts follow the
  record's reason, as the monitor's follow the decision;
* encoder output: the monitor counts an encoded codeword in ``CW_ENCODED`` only if its slot
  has not failed at its last beat, else in ``CW_DISCARDED``.

A codeword in a solver finishes its iterations. Codewords decided before their job failed were
decoded and stay counted as such.

Sustained rate: an RS(255,239) codeword arrives every 16 cycles (255 bytes at 16 bytes per
cycle) and every stage takes one codeword per 16 cycles with no bubble: the solvers alternate
(each has 32 cycles for 18 of work), the Chien search starts the next codeword in the cycle
after the previous one's last row, and the buffer refills a slot behind its own release.

The decode stream from the packer reaches the syndrome computer, the erasure unit, the buffer
fill and the Chien search's erasure-flag FIFO through an eager fork (``ers_fork``): each branch
holds ``valid`` until its own handshake, a branch that has taken the beat is masked until all
four have, and the packer's beat retires when the last branch takes it. The four ready outputs
come from registers, so the fork adds one AND gate to the packer's ready; a unit may run one
beat ahead of another, and none relies on lockstep.

Arithmetic and timing
---------------------

At 500 MHz (2 ns at the slow corner of ASAP7) a stage holds at most one variable GF multiply and
a small XOR tree, or constant multipliers and an XOR tree of similar depth. The constant
multipliers in the syndrome lanes, the Horner step, the Chien lanes and steps are fixed powers
of alpha per field. The run-time first consecutive root and length enter through per-profile
constants of the profile unit (``ers_prof_if``), applied by a few variable multipliers: the
syndrome input scale ``alpha^(fcr*i)``, the erasure locator of the top position, the Chien start
offsets ``alpha^(-j(n+z-1))`` and the Forney position factors. The encoder is the one place
with a matrix of variable multipliers (``P x 2*T_MAX``), because its generator is run-time.

Solver result and Forney's formula: the solver's RiBM array of ``3t+1`` cells runs on the
errata syndromes (the coefficients from ``e`` up of ``Gamma(x) S(x)``) with its locator part
seeded with 1, so that it delivers the error locator ``sigma`` (the errors' part of the errata
locator, degree at most ``t``) and the high-order errata evaluator ``omega`` (coefficients
``n-k..2(n-k)-1`` of ``psi(x) S(x)``, ``psi = sigma Gamma`` the errata locator), with one
common scale factor; the erasure locator ``Gamma`` passes through the solver bank unchanged.
Position ``i``, ``X = alpha^i``, is an error where ``sigma(X^-1) = 0`` and an erasure where
``Gamma(X^-1) = 0``; its value is ``X^(-(fcr+n-k)) omega(X^-1) / psi_odd(X^-1)`` with
``psi_odd = sigma_odd Gamma + sigma Gamma_odd`` (``p_odd`` the odd-degree part of ``p``); this
equals the classic ``X^(1-fcr) omega_low(X^-1) / psi'(X^-1)``. This is the specification's
settlement of the architecture's erasure-seeded RiBM, whose ``3t+1`` cells cannot hold both the
errata locator (up to ``2t+1`` coefficients) and the errata evaluator (up to ``2t``) once
``v+e > t``: the error locator needs at most ``t+1`` cells, and the evaluator part ``2t``.

Success is reported only when there is no erasure overflow, no solver degree failure, and the
roots of ``sigma`` found in valid positions that are not erasures (positions ``< n``;
punctured positions count, pad positions do not) equal the degree of ``sigma``: the errata
locator ``psi`` then has ``deg psi`` distinct roots inside the shortened length. Otherwise the
codeword is uncorrectable and written back unmodified.

RAMs and macros
---------------

Every RAM is an ``ers_ram_1r1w`` (one write and one read port) or ``ers_ram_1p`` (one port) wrapper.
Up to 4,096 bits the wrapper is a flip-flop array; a larger one is banked and tiled from the ASAP7
platform's macros: register-file macros (``fakeregfile``, one write and one read port, the write
mask tied to all ones) for ``ers_ram_1r1w``, and the single-port ``fakeram7_256x32`` (no write mask,
whole-word writes) for ``ers_ram_1p``. The depth selects the macro (up to 32 words 32 x 46, up to 64
words 64 x 64, else 128 x 64 in ``ceil(depth/128)`` banks), the width is cut into ``ceil(width/macro
width)`` tiles. A write goes to the bank of its address, a read to the bank of its address, so a
bank arrangement of 1R1W macros keeps one write and one read per cycle. The read word is selected by
a registered bank index and kept in a hold register until the next read, so the wrapper's ports and
timing (read data one cycle after the read, kept until the next read) are those of the flip-flop
array. In synthesis for ASAP7 (``ERS_ASAP7`` defined, syn/config.mk) the macro cells are
instantiated; simulation and ``make elab`` use behavioural models of the same ports
(``ers_ram_rf_macro``, ``ers_ram_sp_macro``), so that both see the same banks and tiles. A read and
a write of one address in one cycle is undefined at the macros; no user does it.

======================  =================  ===========================  ==================
RAM                     enterprise         macros (enterprise)          boot
======================  =================  ===========================  ==================
codeword buffer         256 x 160          6 x regfile 128x64 (2 x 3)   4 x regfile 128x64
errata store            256 x 160          6 x regfile 128x64 (2 x 3)   4 x regfile 128x64
read reorder buffer     256 x 130          6 x regfile 128x64 (2 x 3)   64 x 34, flops
write burst buffer      32 x 144           4 x regfile 32x46            32 x 36, flops
descriptor prefetch     32 x 263           6 x regfile 32x46            8 x 275, flops
Chien erasure flags     128 x 33           1 x regfile 128x64           256 x 9, flops
other buffers, FIFOs    up to 4,096 bits   flops                        flops
======================  =================  ===========================  ==================

The wide configuration (next release), by RAM as its units have it:

======================  ==========  ===========================  ==============================
RAM                     wide        macros (wide)                stored word (byte parity)
======================  ==========  ===========================  ==============================
read reorder buffer     256 x 258   10 x regfile 128x64 (2 x 5)  256 x 291
write burst buffer      32 x 288    8 x regfile 32x46            32 x 324 (data channel)
status burst buffer     8 x 288     flops                        8 x 324, 2,592 bits
codeword buffer         256 x 320   12 x regfile 128x64 (2 x 6)  256 x 360
errata store            256 x 320   12 x regfile 128x64 (2 x 6)  256 x 360
monitor capture rings   10 entries  flops                        no wrapper; each array at most
                                                                 3,300 bits (``r_gamma``, 10 x
                                                                 330; 3,720 with byte parity)
======================  ==========  ===========================  ==============================

The codeword buffer and the errata store hold ``N_SLOTS = 8`` slots of ``ceil(1023/32) = 32``
rows of 32 symbols: the same 256 words as in the enterprise configuration, twice as wide (five
64-bit tiles without parity, six with its 40 bits).

The GF inverse tables of the Chien search and Forney unit are constant tables of logic, not
RAMs. The trace buffer of the debug unit uses ``ers_ram_1p``.

RAM parity
----------

A feature of the next release (after 1.0). Every ``ers_ram_1r1w`` and ``ers_ram_1p`` stores one
even-parity bit per byte of its word (bits ``8g+7..8g``; the last byte is partial when the width
is not a multiple of 8) beside the word, generated at the write port (``ers_ram_par``) and
checked at the read port: ``rd_perr[g]`` flags byte ``g`` of ``rd_data`` with the read data's
timing and is kept with it. The check is an XOR tree of nine inputs behind the read data, so no
unit hand-codes parity. Parameter ``PARITY`` enables it; both shipped configurations ship with
it on. The macro tiling takes the wider word, and flip-flop arrays carry the same bits. Stored
widths and macros in the enterprise configuration: codeword buffer 256 x 180 (6 register-file
macros, as without parity), errata store 256 x 180 (6), reorder buffer 256 x 147 (6), data
write burst buffer 32 x 162 (4), descriptor prefetch 32 x 296 (7 instead of 6), Chien erasure
flags 128 x 38 (1), trace 1024 x 144 (20 single-port macros instead of 16).

A failing word counts when its unit uses it: a word read and dropped unused is not an error.
Each used failing word is reported once on the owning unit's ``ers_perr_if`` with its RAM
(``par_ram_e``), its word address and, where the word belongs to a job, the job slot. The
queue manager fails that job with completion status ``PARITY`` (8); the register block sets
``ERR_CAUSE.PARITY`` (and so the error interrupt) and captures the first error since the
cause was last cleared in ``PAR_CAPTURE``; the monitor counts the reports of each RAM
(counters ``PAR_ERR[r]``). A parity error never hangs a queue and never lets a codeword be
reported correct; like an AXI error it is job-local, and every descriptor still gets exactly
one completion, in order.

==========================  ======================  ==========================================
RAM (``par_ram_e``)         word used when          reaction
==========================  ======================  ==========================================
0 read reorder buffer       the beat is delivered   data streams: the job of the beat's slot
                            to its stream's         fails; the beat reaches the packer with
                            consumer                ``perr`` set and is otherwise passed on
                                                    (the job's codewords are discarded as
                                                    after a read error). Descriptor stream:
                                                    no job report; the descriptor of the beat
                                                    completes as a failed fetch does (tag 0),
                                                    with status ``PARITY``
1 write burst buffer,       the beat is read for    the beat goes out with WSTRB = 0; the job
data channel                W                       of its slot fails, so its later bursts go
                                                    out with WSTRB = 0
2 write burst buffer,       the beat is read for    the same
record channel              W
3 write burst buffer,       the beat is read for    the beat goes out with WSTRB = 0 and the
completion channel          W                       entry's write counts as failed, as an
                                                    entry write answered SLVERR: the queue
                                                    enters its CQ error state; no job report
4 codeword buffer           the row is read for     the job of the codeword fails; the
                            release                 codeword's record is dropped with the
                                                    job's, so it is never reported correct
5 errata store              the row's values are    the same
                            read for release
6 Chien erasure flags       the entry is read by    the codeword's decision carries
                            the decision scan       ``discard`` (released without output, not
                                                    counted as decoded); its job fails
7 descriptor prefetch       the entry is popped     the descriptor completes with status
                            for dispatch            ``PARITY`` and no data traffic, as a
                                                    failed check does; its tag is the entry's
                                                    when the bytes holding the tag passed,
                                                    else 0; no job report (no job slot); the
                                                    queue goes on
8 trace RAM                 a window read of the    the entry reads back with word 1 bit 15
                            entry                   (``PERR``) set; no job is affected
==========================  ======================  ==========================================

A write burst buffer's beat that the write engine hands to W in the cycle it is written (the
data channel's, into an empty buffer) is not read from the RAM: it is not checked, and its
stored copy is never read. Status and completion beats are always read from their buffer.

A job's data in the destination are undefined once it has failed, as after a read error: bytes
of bursts that started before the failure reached the queue manager may be written with their
strobes. The completion status says that the data are not good.

Descriptors. A descriptor beat that failed the reorder buffer's check and also answered an
error response completes as a read error (read error first). The parity of a prefetch entry
ranks before every other descriptor check. Its tag counts as passed when the bytes holding the
tag and the failed-fetch flag passed; when a byte holding the entry's SQ head failed, the
completion reports the queue's SQ head at dispatch instead, which is at or past the descriptor.

Reports and job slots. A report with ``job = 1`` reaches the queue manager no later than one
cycle after the job's last completion event; the words a job needs are all used before then.
A word used after its job has failed (a beat drained from a cut command) is reported with
``job = 0``, since its slot may already hold another job.

What counts as a use. A word counts whole: a failing byte in a pad or punctured lane of a
codeword buffer row still reports (masking by lane would hide an injection into byte 0 of row
0, a pad lane of RS(255,239) at P = 16). A codeword buffer row is used when it goes out with
output, an errata row when its values are applied (decision ok), a Chien flag entry when the
decision scan reads it for a codeword not yet discarded. A trace entry is checked only if it
has been written since reset (the RAM has no initial contents), and each window read of a
failing entry reports once. A data write beat passed straight to W from an empty burst buffer
is not read from the RAM and is not checked.

Records of a failed job. A codeword's status record enters the record path when its release
starts, before its later rows are read, so the record of the codeword whose row b > 0 fails
may already be written. As for every failed job, the destination, records included, is then
undefined; the completion's status ``PARITY`` is what software acts on.

Injection. ``PAR_INJ`` selects a RAM and a count: the RAM's wrappers invert the stored parity of
their next ``COUNT`` writes (the bit of byte 0, or with ``ALL`` every byte's bit), so the word
fails when it is read back. The monitor broadcasts the load to every wrapper (one register
stage); each wrapper keeps its own count, so a RAM of several wrappers (boot's descriptor
prefetch, one wrapper per beat and one for the entry state) inverts the next ``COUNT`` writes of
each. The injection never stalls the datapath.

Rebuild path
------------

A feature of the next release (after 1.0). Storage rebuilds symbols that are known lost (a
failed die, plane or column): every codeword of a job misses the same positions and there are
no errors to find. The rebuild opcode reconstructs up to ``n-k`` erased symbols per codeword
from the syndromes with a multiply-accumulate array, without the solver bank and without the
Chien search, at the decode rate and with a shorter latency. It computes from the plain
syndromes (the syndrome computer's, with each codeword's erasure count), so that a column
syndrome accumulator can feed it later: the erasure locator of a rebuild job is a job
constant, so no per-codeword pass of the erasure unit lies on the rebuilt path, and only
fallback codewords take the erasure unit's output to the solver bank.

Job. Opcode 4 (rebuild) takes the source, destination, profile and count of a decode job, and
an erasure position list: ``n_list`` (descriptor bits 53:48) 16-bit little-endian entries at the
list address (the bitmap address field; the bitmap flag and the copies field are ignored). An
entry is a position ``i`` in the profile's numbering (position ``n-1`` is the first stored
symbol, stored symbol ``s`` of a codeword is position ``n-1-s``); a valid entry has
``p <= i <= n-1`` (a transmitted symbol; bits 15:10 zero). The engine adds the ``p`` punctured
positions ``p-1..0`` itself; the job's erasure count is ``e = n_list + p`` for every codeword.
Status records, the completion and the output are those of a decode job.

Descriptor errors (completion status ``BAD_LIST``, 9, one completion in order):

* at dispatch, with no data traffic: ``n_list + p > n-k``, or an odd list address (the list is
  an array of 16-bit entries); these checks come after the opcode, count and profile checks;
* after the list is read: an entry out of range, or a position listed twice. The job then
  fails like a job with a read error (no new reads, issued reads drained, its codewords
  discarded, completion after the drain); the rebuild unit reports it on ``ers_jobfail_if``
  before any decision of the job, so no codeword of a job with a bad list is written.

An SLVERR or DECERR on the list read is a read error of the bitmap stream (status
``READ_ERROR``, stream 1); as the job's first error it names the job, whatever the rebuild unit
then finds in the list. A bad list found in the same cycle as other errors of the job ranks
after a parity error and before an abort.

Flow. The queue manager reads the list on the bitmap stream (one read of ``2*n_list`` bytes,
none when ``n_list = 0``) before the job's codeword reads. The packer takes the list before the
job's first codeword, hands it to the rebuild unit on ``ers_plist_if`` (one transfer per list
beat, the last marked; an empty list sends one empty transfer, and a beat of a failed list read
carries no entry, so the rebuild unit sees exactly one list per rebuild job),
and flags the listed positions (in range) and the punctured positions as erasures in every
codeword of the job (``ctx.rebuild`` = 1). The syndrome computer and the erasure unit treat the
codeword as a decode codeword with those erasures; the syndrome computer also counts the
erased lanes of each codeword (``ers_synd_if.n_era``), and a fork gives its output to the
erasure unit and to the rebuild unit. The rebuild unit takes both streams, the syndromes
(``syn``) and the erasure unit's output (``in``), in stream order; every decode-path codeword
passes it, and each ``in`` transfer leaves to the solver bank:

* not a rebuild codeword: its syndromes are dropped; passed on to the solver bank unchanged;
* a rebuild codeword of a job whose list is bad, discarded (``ctx.discard``), or with an
  erasure count other than the job's ``e``: passed on to the solver bank (the codeword buffer
  discards the first two);
* a rebuild codeword whose spare errata syndromes ``Q_0..Q_(n-k-e-1)`` are not all zero (only
  possible when ``e < n-k``): it holds errors beyond the lost symbols and falls back to the
  errors-and-erasures path: passed on to the solver bank with the same erasures (the erasure
  unit's output); the Chien search decides it (record flag ``fallback``), correcting
  ``2v+e <= n-k`` and marking the rest uncorrectable;
* otherwise it is rebuilt: from its syndromes the rebuild unit computes its ``e`` values, sends
  the codeword buffer the errata rows that hold a listed or punctured position and a decision
  (``ok``, ``n_err`` 0, ``n_era`` = e, ``rbd`` = 1, ``unchecked`` when ``e = n-k``: no
  redundancy was left to check), and when the erasure unit's output of the codeword arrives it
  passes a ``skip`` token to the solver bank, which the bank passes through like an erasure
  overflow (no iterations) and the Chien search uses only to drop the codeword's erasure
  flags, in stream order, with no output.

The verdict of each rebuild codeword (rebuilt or not) comes from its syndromes and waits in
the rebuild unit for the codeword's ``in`` transfer, so the rows and the decision of a rebuilt
codeword reach the codeword buffer before the erasure unit's pass of it has ended.

Reconstruction. For the job's positions ``i_j``, ``X_j = alpha^(i_j)``, the erasure locator
``Gamma(x) = prod_k (1 + X_k x)`` and ``g_j(x) = Gamma(x) / (1 + X_j x)``, the syndromes of a
codeword whose only errata are the values ``Y_k`` at those positions,
``S_s = sum_k Y_k X_k^(fcr+s)``, give ``sum_t g_(j,t) S_(e-1-t) = Y_j X_j^(fcr+e-1) D_j``
with ``D_j = g_j(X_j^-1) = prod_(k != j) (1 + X_k X_j^-1)``, since ``g_j(X_k^-1) = 0`` for
``k != j``. The reconstruction constants, computed once per job, are

* the coefficient rows ``w_j(u) = g_(j,e-1-u)``, ``u < e`` (the per-job ``e x e`` matrix, up
  to the scale ``c_j``);
* ``c_j = X_j^(-(fcr+e-1)) / D_j`` (``D_j`` is zero exactly when ``X_j`` is listed twice,
  which is how a repeated position is found);
* ``Gamma``'s coefficients for the spare check;
* the row ``(n+z-1-i_j) / P`` and lane ``(n+z-1-i_j) mod P`` of the position.

Per codeword the value of position ``i_j`` is ``e_j = c_j * sum_(u<e) w_j(u) S_u`` (``e``
products per value) and the spare errata syndromes are
``Q_i = sum_(u<=e) Gamma_(e-u) S_(i+u)``, ``i < n-k-e`` (coefficient ``e+i`` of
``S(x) Gamma(x)``, as the erasure unit forms them), in ``2*T_MAX`` lanes of the unit's array
(``e`` value lanes and ``n-k-e`` check lanes, at most ``n-k <= 2*T_MAX``). Reconstructed
values are XORed into the stored symbols at release, like any errata value, so the content of
a lost symbol in memory does not matter.

Codeword buffer. Errata rows and decisions come from two sources (the Chien search and the
rebuild unit), merged into one errata and one decision stream in front of the buffer
(``ers_cbuf_arb``). Both are slot-addressed: each row and decision carries the codeword's buffer
slot (``ctx.buf_slot``, the decode codeword count modulo ``N_SLOTS``, set by the packer), the
errata store has one area per slot, and a row not sent reads as zero. Release stays in slot
(fill) order. This is the interface that GMD trials will use.

Counters and trace: ``CW_REBUILT`` (25), ``CW_FALLBACK`` (26) and ``CW_UNCHECKED`` (27) count
rebuilt, fallen-back and unchecked decisions (not discarded); a rebuilt decision counts in
``CW_DECODED``, ``ERASURES`` and ``HIST[0]`` like a decode decision. The ``CW_DECISION`` trace
event carries the record's three flags in word 3 bits 6:4. A rebuilt decision never triggers
halt-on-failure (it has no solver state to capture), whatever ``HALT_CTRL``; a fallback
codeword is decided by the Chien search and halts like any decode codeword.

Targets (enterprise, ``top_enterprise_perf``): RS(255,239) with 16 erased positions, 64
contiguous codewords, at least 14 input bytes per cycle and last R to first W of a codeword at
most 32 cycles, isolated and worst of 64; RS(255,223) with 32 erased positions at least 14
input bytes per cycle; RS(528,514) in GF(2^10) with 14 erased positions at least 12 input bytes
per cycle. In the wide configuration the rates are twice these (``top_wide_perf``: RS(255,223)
with 32 erased positions at least 28 input bytes per cycle), as its other figures are twice the
enterprise ones.

Job flow and ordering
---------------------

1. Fetch. Software writes the SQ tail doorbell; the queue manager prefetches a few descriptors
   per queue in bursts (never across the ring wrap or 4 KB) and advances the SQ head: a
   fetched descriptor is accepted.
2. Arbitrate. Weighted round-robin among queues with a prefetched descriptor, a reserved CQ
   entry (jobs in flight + CQ occupancy < CQ size, so a completion never waits for CQ space)
   and a free job slot.
3. Dispatch into one of 4 job slots after the checks (opcode, count, copy count, profile valid
   and within ``T_MAX``); a failed check completes with an error status and moves no data. A
   profile being computed makes dispatch wait; its use count (lock) stays raised until the job
   retires. The job's read and write commands are issued at dispatch.
4. Data. The read engine serves the jobs' read streams in dispatch order; the datapath takes
   codewords in dispatch order; the output merge keeps that order across encoder and decoder.
5. Retire. A job is finished when its last codeword has passed the output merge, every write
   (data and records) has its B response and no read of it is outstanding. Completion entries
   of a queue are written in submission order; after the entry's own B response the CQ tail
   advances and the queue interrupt is raised, subject to coalescing.

Every accepted descriptor gets exactly one completion, in submission order within its queue,
through aborts and AXI errors. Jobs of different queues may complete out of order.

Data mover
----------

Read engine: read commands split into INCR bursts of at most 16 beats that never cross 4 KB; at
most ``AXI_MAX_RD`` outstanding. The reorder buffer is one 1R1W RAM of ``AXI_MAX_RD`` burst
slots of 16 beats; an AR is issued only with a free slot, so RREADY never drops for lack of
space. Each read stream (descriptor, bitmap, copies 0-2) has its own ARID and an in-order list
of its slots. Write engine: commands of three channels (data, records, completions), bursts of
at most 16 beats without 4 KB crossing, at most ``AXI_MAX_WR`` outstanding, AW may run ahead
of W; B responses tracked per command.

Errors
------

=============================  ===============================================================
event                          effect
=============================  ===============================================================
descriptor check fails         error completion, no data traffic
RRESP SLVERR/DECERR            job failed (response and stream recorded); no new reads or
                               writes for it; issued reads drained; a codeword cut short is
                               finished with dummy beats flagged discard; its codewords are
                               discarded at release; issued write bursts complete with
                               WSTRB = 0; completion after the drain
BRESP SLVERR/DECERR            the same, with a write-error status
RAM parity error (next         the same, with status ``PARITY`` for the job whose word it was
release)                       ("RAM parity" above)
bad rebuild position list      at dispatch (too many entries, odd address): error completion
(next release)                 ``BAD_LIST``, no data traffic; found after the list read (out of
                               range, repeated): as an AXI error, with status ``BAD_LIST``
                               ("Rebuild path" above)
queue abort                    fetching stops; every accepted unfinished job of the queue,
                               prefetched ones included, completes as aborted after its
                               traffic has drained and its codewords have left the pipeline;
                               then abort done
uncorrectable codeword         not a job error: the record says so with a reason, the data
                               are written unmodified
write to a locked profile      refused: SLVERR, sticky cause, error interrupt
unmapped register address      SLVERR
=============================  ===============================================================

Other jobs are never affected by an error in one job.

Debug and performance monitor
-----------------------------

Counters (codewords by opcode, corrected-symbol histogram, erasures, uncorrectables, stall
cycles per unit boundary, queue occupancy) with atomic snapshot-and-clear; a trace RAM of
per-job events with timestamps and a stop-on-uncorrectable trigger; error injection by register
mask at the decoder input, in a register stage of its own between the packer and the decode
fork (one cycle, in the first row of the table of section "Decode pipeline and latency
budget"); halt-on-failure with readout of syndromes, locator and evaluator.
None of this back-pressures the datapath unless a halt is armed.
