Register map
============

The engine's registers are 32 bits wide on the AXI4-Lite subordinate port (``reg_clk``), in a
64 KB byte-address space. The offsets and fields are the constants of
``rtl/common/ers_reg_pkg.sv``; ``sw/ers_regs.h`` carries the same values for software and the
test environment (a test compares the two). Every register lives in the core clock domain; an
access crosses once through the register block (see the register block's chapter).

Access rules
------------

* Accesses are single 32-bit transfers. Byte strobes select the bytes written; a write with
  AWADDR bits 1:0 not zero (a byte or half-word store as a processor issues it) writes the
  strobed bytes of the addressed register; address bits 1:0 are ignored.
* Access types: **RO** read-only, writes are ignored and answered OKAY; **RW** read/write, bits
  outside the listed fields read as zero and ignore writes; **W1C** status bits set by events
  and cleared by writing 1 (writing 0 changes nothing; an event in the same cycle as the clear
  wins); **WO** write-only, reads as zero; **doorbell** RW whose write starts work.
* An address outside every listed register answers SLVERR (read and write; read data zero) and
  changes nothing;
  so does an access to a unit's range that the unit refuses (a write to a locked profile).
* Reset values hold after both resets; status registers then follow the engine's state.

Address ranges
--------------

===============  =================  ==========================================================
range            owner              contents
===============  =================  ==========================================================
0x0000-0x0FFF    ers_regs           global registers
0x1000-0x1FFF    ers_qm             queue ``q`` at ``0x1000 + q x 0x40``, ``q < N_QUEUES``
0x2000-0x2FFF    ers_prof           profile ``p`` at ``0x2000 + p x 0x20``, ``p < N_PROFILES``
0x3000-0x3FFF    ers_dbg            monitor registers (counters, trace control, injection,
                                    halt)
0x4000-0x7FFF    -                  unmapped: SLVERR
0x8000-0xFFFF    ers_dbg            debug window: trace RAM, halt snapshot, profile constants
===============  =================  ==========================================================

Queue registers past the last queue, profile registers past the last profile and the unused
offsets inside a queue (0x3C) or profile (0x1C) block answer SLVERR.

Global registers
----------------

=======  ===============  ======  ===============  ===========================================
offset   name             access  reset            fields
=======  ===============  ======  ===============  ===========================================
0x0000   ID               RO      0x45525331       "ERS1"
0x0004   VERSION          RO      0x00010000       major 31:16, minor 15:0
0x0008   CONFIG0          RO      parameters       see below
0x000C   CONFIG1          RO      parameters       see below
0x0010   CTRL             RW      0x0              0 ENABLE: the engine dispatches jobs
0x0014   STATUS           RO      0x1              0 IDLE: no job in flight, nothing
                                                   outstanding on AXI; 1 HALTED: a
                                                   halt-on-failure stop is in effect
0x0018   PACE_CTRL        RW      0x0              15:0 BYTES: fixed read-ahead allowance in
                                                   bytes; 16 FIXED: 1 uses BYTES (capped at
                                                   AXI_MAX_RD x 16 x AXI_DW/8), 0 the
                                                   measured allowance (Architecture, "Read
                                                   pacing")
0x001C   PACE_STATUS      RO      0x0              15:0 ALLOW: read-ahead allowance in use, in
                                                   bytes; 31:16 LAT: measured memory read
                                                   latency of copy-0 bursts, AR handshake to
                                                   first R beat, in core cycles (the latest
                                                   burst whose first beat followed an idle
                                                   R cycle, lowered by any later burst that
                                                   took less, raised by the wait of a burst
                                                   while R is idle; saturates at AXI_MAX_RD
                                                   x 16, the latency whose allowance is the
                                                   cap)
0x0020   IRQ_STATUS       W1C     0x0              0 ERROR: an ERR_CAUSE bit was set;
                                                   1 HALT: the pipeline halted
0x0024   IRQ_ENABLE       RW      0x0              0 ERROR, 1 HALT
0x0028   ERR_CAUSE        W1C     0x0              0 PROF_LOCKED: a write to a locked or
                                                   computing profile was refused;
                                                   1 PROF_BAD: a profile commit found invalid
                                                   fields; 2 JOB: a job completed with an error
                                                   status; 3 TRACE_DROP: a trace event was
                                                   dropped; 4 PARITY: a RAM word failed its
                                                   parity check (clearing it also clears
                                                   PAR_CAPTURE.VALID)
0x0030   CQ_IRQ_STATUS    W1C     0x0              bit q: queue q raised its completion
                                                   interrupt (subject to coalescing)
0x0034   CQ_IRQ_ENABLE    RW      0x0              bit q: enable of queue q's interrupt
0x0038   SCRATCH          RW      0x0              31:0 free for software
0x0040   PAR_CAPTURE      RO      0x0              15:0 ADDR: word address; 19:16 RAM
                                                   (Architecture, "RAM parity"); 31 VALID:
                                                   the first parity error since reset or
                                                   since ERR_CAUSE.PARITY was last cleared
                                                   (the lowest RAM number among errors of
                                                   one cycle; an error in the cycle of the
                                                   clear is captured). Reads 0 while VALID
                                                   is 0; VALID equals ERR_CAUSE.PARITY
=======  ===============  ======  ===============  ===========================================

Other offsets of the global range answer SLVERR.

CONFIG0 and CONFIG1 report the build parameters:

========  =======  ======================================  ===============  =========
register  bits     field                                   enterprise       boot
========  =======  ======================================  ===============  =========
CONFIG0   7:0      ``P`` symbols per cycle                 16               4
CONFIG0   15:8     ``T_MAX``                               16               4
CONFIG0   19:16    ``N_QUEUES``                            8                2
CONFIG0   23:20    ``N_SOLVERS``                           2                1
CONFIG0   27:24    ``N_SLOTS``                             4                2
CONFIG0   31:28    ``N_PROFILES``                          8                2
CONFIG1   7:0      AXI data bytes (``AXI_DW``/8)            16               4
CONFIG1   15:8     ``AXI_MAX_RD``                          16               4
CONFIG1   23:16    ``AXI_MAX_WR``                          8                4
CONFIG1   31:24    log2 ``TRACE_DEPTH``                    10               4
========  =======  ======================================  ===============  =========

That is CONFIG0 = 0x84281010 and CONFIG1 = 0x0A081010 in the enterprise configuration,
CONFIG0 = 0x22120404 and CONFIG1 = 0x04040404 in boot. The CONFIG field positions are not in
``ers_reg_pkg.sv``; this table and ``sw/ers_regs.h`` (``ERS_CONFIG*``) define them.

Interrupt outputs (``reg_clk`` domain, levels): ``irq_error`` = IRQ_STATUS.ERROR AND
IRQ_ENABLE.ERROR, ``irq_halt`` = IRQ_STATUS.HALT AND IRQ_ENABLE.HALT, ``irq_cq[q]`` =
CQ_IRQ_STATUS[q] AND CQ_IRQ_ENABLE[q]. An ERR_CAUSE bit and IRQ_STATUS.ERROR are set by the same
event and cleared independently.

Queue registers
---------------

Queue ``q`` at ``0x1000 + q x 0x40``:

======  ===========  ========  =====  ======================================================
offset  name         access    reset  fields
======  ===========  ========  =====  ======================================================
0x00    SQ_BASE_LO   RW        0x0    31:5 SQ ring base address bits 31:5 (4:0 read as zero:
                                      32-byte aligned)
0x04    SQ_BASE_HI   RW        0x0    31:0 SQ ring base address bits 63:32
0x08    SQ_SIZE      RW        0x0    15:0 SQ entries, 2..65535
0x0C    SQ_TAIL      doorbell  0x0    15:0 index of the next entry software will write
0x10    SQ_HEAD      RO        0x0    15:0 index of the next descriptor the engine fetches;
                                      every entry before it has been accepted
0x14    CQ_BASE_LO   RW        0x0    31:4 CQ ring base address bits 31:4 (3:0 read as zero)
0x18    CQ_BASE_HI   RW        0x0    31:0 CQ ring base address bits 63:32
0x1C    CQ_SIZE      RW        0x0    15:0 CQ entries, 2..65535
0x20    CQ_HEAD      doorbell  0x0    15:0 index of the next entry software will read
0x24    CQ_TAIL      RO        0x0    15:0 index of the next entry the engine writes
0x28    CTRL         RW        0x0    0 ENABLE: fetch and dispatch from this queue;
                                      1 ABORT: write 1 to abort the queue (self-clearing,
                                      reads 0)
0x2C    STATUS       RO / W1C  0x0    0 ACTIVE (RO); 1 ABORT_DONE (W1C): every accepted job
                                      of an aborted queue has completed; 2 CQ_ERROR (W1C):
                                      a completion entry's own write got SLVERR or DECERR,
                                      the queue's ENABLE is held clear while it is set
0x30    WEIGHT       RW        0x1    7:0 weighted round-robin weight
0x34    ADDR_EXT     RW        0x0    23:0 address bits 63:40 of every descriptor address
0x38    COAL         RW        0x0    7:0 completion count, 31:16 timeout in core cycles
                                      (interrupt coalescing)
======  ===========  ========  =====  ======================================================

Rings: the SQ holds ``SQ_SIZE`` 32-byte descriptors at ``SQ base + index x 32`` and is full when
``(tail + 1) mod SQ_SIZE = head``; the CQ holds 16-byte completion entries at
``CQ base + index x 16``. Software zeroes the CQ before enabling the queue; the engine writes
entries with the phase bit 1 on the first pass over the ring and inverts it on every wrap, and
dispatches a job only when its completion has room (jobs in flight + CQ occupancy < CQ size).
The completion entry's ``sq_head`` field tells software which SQ entries it may reuse. The
descriptor, completion entry and status record layouts are in the "Memory formats" chapter.

Profile registers
-----------------

Profile ``p`` at ``0x2000 + p x 0x20``:

======  ======  ======  ===================================================================
offset  name    access  fields
======  ======  ======  ===================================================================
0x00    FIELD   RW      0: 0 GF(2^8), 1 GF(2^10)
0x04    N       RW      9:0 codeword length n
0x08    K       RW      9:0 message length k
0x0C    FCR     RW      9:0 first consecutive root
0x10    PUNCT   RW      5:0 punctured parity symbols p
0x14    COMMIT  WO      0: write 1 to check the fields and compute the generator and constants
0x18    STATE   RO      1:0 state (0 INVALID, 1 COMPUTING, 2 VALID); 8 LOCKED (in use by a
                        job in flight); 23:16 use count (jobs in flight)
======  ======  ======  ===================================================================

Reset values: the shipped profiles read their codes and reach VALID after the post-reset
computation (STATE reads COMPUTING until then); every other profile reads zero and INVALID.

============  ===========================  ===========================
profile       enterprise                   boot
============  ===========================  ===========================
0             GF(2^8), n 255, k 239        GF(2^8), n 255, k 247
1             GF(2^10), n 528, k 514       GF(2^10), n 528, k 520
2..7          zero, INVALID                (not present: SLVERR)
============  ===========================  ===========================

All shipped profiles have FCR 0 and PUNCT 0. A commit whose fields do not make a code of the
architecture chapter (``n <= 2^m-1``, ``2 <= n-k <= 2*T_MAX``, ``p < n-k``) leaves the profile
INVALID and sets ERR_CAUSE.PROF_BAD. While a profile is COMPUTING or LOCKED, writes to its
registers are refused with SLVERR and set ERR_CAUSE.PROF_LOCKED; dispatch of a job using a
COMPUTING profile waits.

Monitor range and debug window
------------------------------

``0x3000-0x3FFF`` holds the debug and performance monitor's registers; ``0x8000-0xFFFF`` is the
debug window that reads core-domain state. Their behaviour is in the monitor unit's chapter.
Offsets of the monitor range not listed below answer SLVERR, except the counter snapshot area
``0x3400-0x37FF``, whose unlisted indices read as zero.

Monitor registers
~~~~~~~~~~~~~~~~~

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x3000   MON_CTRL         WO      0x0         0 SNAP: write 1 to snapshot and clear every
                                              counter in one cycle
0x3004   MON_SNAP_COUNT   RO      0x0         31:0 snapshots taken since reset (wraps)
0x3008   TIMESTAMP        RO      0x0         31:0 free-running core-cycle counter
0x3010   TRC_CTRL         RW      0x00FE0000  0 ENABLE; 1 STOP_FULL (0 wrap, 1 stop when
                                              full); 2 TRIG_UNC: stop-on-uncorrectable
                                              trigger armed (a discarded codeword's
                                              decision never triggers); 23:16 EVENT_MASK:
                                              bit e records event type e (1..7)
0x3014   TRC_CLEAR        WO      0x0         0: write 1 to set the write pointer to 0 and
                                              clear WRAPPED, STOPPED, TRIGGERED and TRC_DROPS
0x3018   TRC_POST         RW      0x0         15:0 entries written after the trigger entry
                                              before the trace stops
0x301C   TRC_STATUS       RO      0x0         15:0 WR_PTR: index of the next entry;
                                              16 WRAPPED; 17 STOPPED; 18 TRIGGERED
0x3020   TRC_DROPS        RO      0x0         31:0 events dropped since the last TRC_CLEAR
                                              (saturating)
0x3030   INJ_CTRL         RW      0x0         0 ARM; 1 EVERY (0 one-shot: ARM clears at the
                                              first injected codeword); 2 BY_TAG; 3
                                              BY_INDEX; 4 ERASE: also set the erasure flag
                                              of the injected lanes
0x3034   INJ_TAG          RW      0x0         15:0 job tag selected (with BY_TAG)
0x3038   INJ_INDEX        RW      0x0         15:0 codeword index selected (with BY_INDEX)
0x303C   INJ_BEAT         RW      0x0         8:0 beat of the codeword (0 first)
0x3040   INJ_LANES        RW      0x0         P-1:0 lane mask (bit l = lane l)
0x3044   INJ_SYM          RW      0x0         9:0 symbol XOR mask (9:8 ignored in GF(2^8))
0x3050   HALT_CTRL        RW      0x0         0 ARM (clears when a halt triggers); 1 ANY:
                                              halt on any codeword, not only uncorrectable;
                                              a discarded codeword never halts, nor one
                                              decided by the rebuild unit
0x3054   HALT_RESUME      WO      0x0         0: write 1 to end the halt and release
0x3058   HALT_STATUS      RO      0x0         0 HALTED; 1 SNAP_VALID: a snapshot was taken;
                                              2 SNAP_MATCH: the captured stage entries
                                              belong to the halting codeword
0x305C   HALT_CTX         RO      0x0         15:0 codeword index; 17:16 job slot; 22:20
                                              profile; 26:24 queue
0x3060   HALT_TAG         RO      0x0         15:0 job tag
0x3064   HALT_DEC         RO      0x0         0 OK; 3:1 reason; 4 FAIL (solver degree
                                              failure); 5 OVERFLOW (more erasures than
                                              n-k); 13:8 n_err; 21:16 n_era (decision);
                                              29:24 error locator degree (sigma)
0x3068   HALT_ERA         RO      0x0         5:0 erasure count of the erasure unit; 8
                                              overflow
0x3070   PAR_INJ          RW      0x0         3:0 RAM; 8 ALL (invert every byte's parity
                                              bit, else byte 0's); 23:16 COUNT: writes to
                                              invert (0 cancels the RAM's pending
                                              injection); 31 ARM: write 1 to load the
                                              RAM's wrappers (reads as 0). Reads return
                                              the last value written, ARM as 0
0x3400   CNT_SNAP         RO      0x0         counter i: 0x3400 + 8i bits 31:0, 0x3404 +
                                              8i bits 47:32 (i < 112; see the monitor
                                              chapter for the list)
=======  ===============  ======  ==========  ==============================================

Counter indices: 0 CYCLES, 1 CW_DECODED, 2 CW_ENCODED, 3 CW_DISCARDED, 4 SYM_CORRECTED,
5 ERASURES, 6 UNC_ERASURE_OVF, 7 UNC_DEGREE_FAIL, 8 UNC_ROOT_COUNT, 9 CW_INJECTED, 10 RD_BEATS,
11 WR_BEATS, 12 RD_ERR, 13 WR_ERR, 14 TRACE_DROPS, 16 STALL_PACK, 17 STALL_SYN, 18 STALL_ERA,
19 STALL_KES, 20 STALL_CSEE, 21 STALL_CBUF, 22 STALL_WRITE, 23 STALL_ENC, 24 HALT_CYCLES,
25 CW_REBUILT, 26 CW_FALLBACK, 27 CW_UNCHECKED (rebuild path, next release),
32+b HIST[b] (b = 0..T_MAX), 33+T_MAX HIST_UNC, 64+4q SQ_OCC_SUM[q], 65+4q SQ_OCC_MAX[q],
66+4q CQ_OCC_SUM[q], 67+4q CQ_OCC_MAX[q], 96+r PAR_ERR[r] (parity errors of RAM r, next release). A discarded codeword (its context flagged discard,
or its job failed or aborted by the time of its decision, or of its last encoder beat) counts
in CW_DISCARDED and in no other codeword, histogram, erasure or uncorrectable counter; its
decision is traced with reason DISCARDED.

Debug window
~~~~~~~~~~~~

===============  ============================================================================
address          contents (read-only; writes answer SLVERR)
===============  ============================================================================
0x8000-0xBFFF    trace entry i at 0x8000 + 16i, word w at + 4w (i < TRACE_DEPTH; entries
                 past TRACE_DEPTH answer SLVERR); word 1 bit 15 PERR: the entry, written
                 since reset, failed its parity check on this read
0xC000 + 4j      halt snapshot: syndrome S_j, bits 9:0 (j < 64; zero for j >= 2*T_MAX)
0xC100 + 4j      errata syndrome T_j: coefficient e+j of Gamma(x)S(x) (zero for j >= n-k)
0xC200 + 4j      erasure locator coefficient Gamma_j (zero for j > 2*T_MAX)
0xC300 + 4j      error locator coefficient sigma_j (zero for j > T_MAX); the errata locator is
                 sigma(x)*Gamma(x)
0xC400 + 4j      errata evaluator coefficient Omega_j: coefficient n-k+j of
                 sigma(x)*Gamma(x)*S(x), same scale as sigma (zero for j >= 2*T_MAX)
0xC500-0xDFFF    unmapped: SLVERR
0xE000 + 0x400p  profile constants of profile p (p < N_PROFILES; below); profiles from
                 N_PROFILES on and the offsets of a profile's block not listed below answer
                 SLVERR
===============  ============================================================================

Profile constants, one word per constant of profile ``p`` at ``0xE000 + 0x400 x p + offset``,
the values of the profile unit's constant table (the profile unit's chapter, "Constants"), with
``z = (-n) mod P``, ``e = n+z-1``, ``c = fcr+n-k``, ``m`` the field's symbol bits and ``alpha``
the field's primitive element. Counts are unsigned in the low bits; symbols are in bits 9:0
(7:0 in GF(2^8)); unused bits read as zero.

=============  ==============  ===============================================================
offset         name            value
=============  ==============  ===============================================================
0x000          NK              ``n-k``
0x004          PAD             ``z``, the front-pad symbols of a decode codeword
0x008          BEATS           ``(n+z)/P``, beats of a decode codeword
0x00C          ENC_BEATS       ``ceil(k/P)``, beats of an encode message
0x010          CW_BYTES        ``ceil(m(n-p)/8)``, bytes of a stored codeword
0x014          MSG_BYTES       ``ceil(mk/8)``, bytes of an encode message
0x018          BMP_BYTES       ``ceil((n-p)/8)``, bytes of a codeword's erasure bitmap
0x01C          SYN_STEP        ``alpha^(-fcr P)``, per-beat factor of the syndrome input scales
0x020          POS_TOP         ``alpha^e``, the locator of lane 0 of beat 0
0x024          FORNEY_STEP     ``alpha^(cP)``, per-row factor of the Forney factors
0x100 + 4l     SYN_SCALE0[l]   ``alpha^(fcr(e-l))``, first-beat syndrome input scale of lane
                               ``l < P``
0x180 + 4l     FORNEY0[l]      ``alpha^(-c(e-l))``, first-row Forney factor of lane ``l < P``
0x200 + 4j     CHIEN_OFF[j]    ``alpha^(-je)``, Chien start offset of coefficient
                               ``j <= 2*T_MAX``
0x300 + 4j     GEN[j]          coefficient ``j <= 2*T_MAX`` of
                               ``g(x) = prod_{i<n-k} (x - alpha^(fcr+i))`` (``GEN[n-k]`` = 1,
                               zero above)
=============  ==============  ===============================================================

The constants are defined while the profile is VALID; while it is COMPUTING they read as the
table holds them at that moment (some entries of the new profile, some of the previous one),
and before the profile's first computation their value is undefined. The tables are registers
of the profile unit: a window read selects from them and never delays the datapath or a commit.

Interrupts and coalescing
~~~~~~~~~~~~~~~~~~~~~~~~~

All three interrupt groups have a status (W1C), an enable (mask) and a level output through the
register block: the completion interrupt per queue (``CQ_IRQ_STATUS``, ``CQ_IRQ_ENABLE``,
``irq_cq[q]``), the error interrupt (``ERR_CAUSE`` cause bits, ``IRQ_STATUS.ERROR``,
``IRQ_ENABLE.ERROR``, ``irq_error``) and the halt interrupt (``IRQ_STATUS.HALT``,
``IRQ_ENABLE.HALT``, ``irq_halt``). Queue ``q``'s completion event (setting
``CQ_IRQ_STATUS[q]``) is coalesced by ``COAL``: it fires when ``max(COUNT, 1)`` landed entries
that asked for an interrupt are pending, or ``TIMEOUT`` core cycles after the first pending one
landed (``TIMEOUT`` = 0: at once), and the pending count and timer restart. ``COAL`` may be
written at any time: the new thresholds apply from the next cycle to the pending count and timer
as they stand (an already reached threshold fires in the next cycle); nothing pending is lost.
A ``CQ_SIZE`` write clears the pending count and timer.
