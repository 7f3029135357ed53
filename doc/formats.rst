Memory formats
==============

All structures are little-endian. Bit positions are those of the named constants in
``rtl/common/ers_pkg.sv``; this chapter is their specification.

Descriptor (32 bytes)
---------------------

Eight submission rings hold 32-byte descriptors at ``SQ base + index x 32`` (the base is 32-byte
aligned, so a descriptor never crosses 4 KB).

==========  ==========  ===============================================================
bits        field       meaning
==========  ==========  ===============================================================
3:0         opcode      1 encode, 2 decode, 3 combine-and-decode, 4 rebuild (next
                        release: architecture chapter, "Rebuild path"); other values
                        invalid
5:4         copies      copies read by combine-and-decode: 2 or 3 (ignored otherwise)
6           bitmap      an erasure bitmap is read from the bitmap address
7           irq         request a completion interrupt (subject to coalescing)
10:8        profile     profile index
11          strict      combine-and-decode: strict vote, every symbol on which the copies
                        do not all agree is an erasure (majority vote when 0; ignored for
                        the other opcodes)
15:12       reserved    zero
31:16       count       codewords in the job, 1..65535 (0 is invalid)
47:32       tag         returned in the completion entry
53:48       n_list      rebuild: entries of the erasure position list (0..n-k-p);
                        ignored otherwise
55:54       reserved    zero
95:56       src0        byte address bits 39:0 of copy 0 (the only source of encode/decode)
135:96      src1        copy 1 (combine-and-decode)
175:136     src2        copy 2 (combine-and-decode with 3 copies)
215:176     bitmap      erasure bitmap address; rebuild: position list address (even)
255:216     dst         destination address
==========  ==========  ===============================================================

Address bits 63:40 of all five addresses come from the queue's ``ADDR_EXT`` register. Any byte
address is legal.

Codeword data
-------------

A stored codeword is its ``n-p`` transmitted symbols (``p`` punctured parity symbols are never
stored), first message symbol (position ``n-1``, the highest degree) first, parity last.
Symbols are packed densely, least significant bit first: symbol ``s`` of a codeword occupies
bits ``m*s .. m*s+m-1`` of the codeword's bit string, ``m`` = 8 or 10. Every codeword starts on
a byte boundary; it takes ``ceil((n-p)*m/8)`` bytes; the unused bits of its last byte are ignored
on read and written as zero. The codewords of a job are contiguous. Encode input is ``k``
message symbols per codeword, packed the same way (``ceil(k*m/8)`` bytes each); the encode
output is the stored codeword.

Erasure bitmap
--------------

One bit per transmitted symbol in transmission order, least significant bit first; bit set =
erasure. Each codeword's bitmap starts on a byte boundary (``ceil((n-p)/8)`` bytes), contiguous
per job.

Erasure position list (rebuild)
-------------------------------

``n_list`` 16-bit little-endian entries at the (even) list address, contiguous: entry ``q`` at
``list + 2q``. Entry = position ``i`` of the profile's numbering, ``p <= i <= n-1`` (stored
symbol ``s`` of a codeword is position ``n-1-s``), bits 15:10 zero, each position at most once;
the same positions are erased in every codeword of the job. The punctured positions are added
by the engine and are not listed. Specification: architecture chapter, "Rebuild path".

Status record (8 bytes)
-----------------------

One per codeword of decode and combine-and-decode jobs, as an array at
``dst + roundup16(count x codeword bytes)``.

=======  ==============  ======================================================
bits     field           meaning
=======  ==============  ======================================================
15:0     cw_idx          codeword index within the job
23:16    n_errors        symbols corrected that were not erasures
31:24    n_erasures      erasures used (bitmap, disagreement, puncturing)
32       uncorrectable   the codeword was written back unmodified
35:33    reason          0 none, 1 erasure overflow, 2 degree failure, 3 root count
36       rebuilt         rebuild job: decided by the rebuild unit (values from the
                         syndromes, ``n_errors`` 0)
37       fallback        rebuild job: spare errata syndromes not zero, decided by the
                         errors-and-erasures path (solver bank and Chien search)
38       unchecked       rebuilt with ``e = n-k``: no redundancy was left to check
63:39    reserved        zero
=======  ==============  ======================================================

Completion entry (16 bytes)
---------------------------

Written at ``CQ base + tail x 16``; software owns an entry when its phase bit equals the phase
of the current pass over the ring (1 on the first pass, then alternating).

========  ===============  ==========================================================
bits      field            meaning
========  ===============  ==========================================================
15:0      tag              descriptor tag
23:16     status           0 OK, 1 bad opcode, 2 bad count, 3 bad copies, 4 bad
                           profile, 5 read error, 6 write error, 7 aborted, 8 parity
                           error (an internal RAM word of the job failed its parity
                           check; next release), 9 bad position list (rebuild: too
                           many entries, odd address, an entry out of range or
                           repeated; next release)
26:24     queue            queue index
47:32     sq_head          (this descriptor's index + 1) mod SQ size; the queue's SQ
                           head at dispatch when a byte holding it failed its parity
                           check (architecture, "RAM parity")
63:48     n_codewords      codewords processed
95:64     n_symbols        symbols corrected (errors and erasures of correctable codewords)
111:96    n_uncorrectable  uncorrectable codewords
113:112   resp             AXI response of the failing transfer, 2 SLVERR or 3 DECERR
                           (read error and write error status only, else 0)
116:114   stream           read error: read stream of the failing transfer, 0 descriptor,
                           1 bitmap, 2-4 copy 0-2; write error: write channel, 0 codeword
                           data, 1 status records (else 0)
117       write            the failing transfer was a write (write error status)
115:112   ram              parity error status only (in place of resp and stream): the
                           RAM whose word failed (Architecture, "RAM parity")
127       phase            phase bit
========  ===============  ==========================================================

Uncorrectable codewords do not make a job fail: the job completes with status OK and counts
them.

For every status other than OK the counts (``n_codewords``, ``n_symbols``, ``n_uncorrectable``)
are zero, and the job's destination holds undefined data. The first error of a job names it: a
job whose read or write failed before its queue was aborted completes with the error, one
aborted first completes as aborted (``resp``, ``stream`` and ``write`` zero). Errors of one
cycle rank read error, write error, parity error, bad position list, abort. A failed
descriptor fetch completes with status 5, stream 0 and tag 0 (its tag could not be read). A
completion entry's own write error cannot be reported in that entry: it puts the queue in its
CQ error state (queue manager chapter, "Errors and abort").
