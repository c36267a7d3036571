==============================================
Addison-CTE DEFLATE Engine Interface Datasheet
==============================================

1 Overview
==========

The DEFLATE engine compresses byte streams into raw DEFLATE streams (RFC 1951)
with dynamic Huffman coding, and decompresses raw DEFLATE streams from any
encoder. A compress job takes one input packet on ``deflate_in`` and sends one
compressed packet on ``deflate_out``. A decompress job takes one compressed
packet on ``inflate_in`` and sends the decompressed bytes on ``inflate_out``.
The two directions run at the same time and share only the control unit, the
job port and the completion queue. The engine is a block of its own (top
module ``ade_dfl_top``) and does not depend on the record engine.

The block has one clock and one active-low asynchronous reset with synchronous
release. All ports are synchronous to ``clk``.

The build parameters are set per file list and are listed in the following
table.

==================  =======  ========  =================================================
Parameter           Default  Range     Meaning
==================  =======  ========  =================================================
HASH_LOG            13       10 to 13  log2 of the compressor hash table entries
BLOCK_LOG           14       12 to 14  log2 of the input bytes of one compressed block
DEF_WINDOW_LOG      15       12 to 15  log2 of the compressor history in bytes
INF_WINDOW_LOG      15       12 to 15  log2 of the decompressor history in bytes
==================  =======  ========  =================================================

The minimum build sets HASH_LOG 10, BLOCK_LOG 12 and both window sizes to
12. The derived constants used below are these.

==================  ==========================================================
Constant            Value
==================  ==========================================================
BLOCK_BYTES         2^BLOCK_LOG
DIST_MAX            2^DEF_WINDOW_LOG - 256, the longest compressor distance
INF_WINDOW          2^INF_WINDOW_LOG, the longest decompressor distance
QUEUE_DEPTH         8 jobs per direction
CPL_DEPTH           16 completion entries
==================  ==========================================================

2 Ports
=======

2.1 Port list
-------------

The ports are listed in the following table.

=====================  =====  ===========  ==============================================
Port                   Dir    Width        Description
=====================  =====  ===========  ==============================================
clk                    in     1            clock
rst_n                  in     1            asynchronous reset, active low
s_axil_aw*             in     12 address   AXI4-Lite write address (awvalid, awready)
s_axil_w*              in     32 data      AXI4-Lite write data (wstrb ignored)
s_axil_b*              out    2 resp       AXI4-Lite write response, always OKAY
s_axil_ar*             in     12 address   AXI4-Lite read address
s_axil_r*              out    32 data      AXI4-Lite read data, rresp always OKAY
job_valid/ready        in     1            job handshake
job_op                 in     1            0 compress, 1 decompress
job_tag                in     16           returned in the completion
job_in_len             in     24           bytes of the job's input packet
job_out_max            in     24           decompress: largest output in bytes;
                                           compress: ignored
deflate_in_t*          in     64 data      compress input (tvalid, tready, tdata,
                                           tkeep, tlast)
deflate_out_t*         out    64 data      compressed stream (tvalid, tready, tdata,
                                           tkeep, tlast, tuser)
inflate_in_t*          in     64 data      decompress input
inflate_out_t*         out    64 data      decompressed bytes with tuser
irq                    out    1            level interrupt
=====================  =====  ===========  ==============================================

2.2 Streams
-----------

Every stream uses valid/ready and transfers a beat in a cycle where both are
high. Byte 0 of a beat is ``tdata[7:0]``. An input packet of N bytes is
ceil(N/8) beats with ``tkeep`` all ones on every beat except the last, where
it is contiguous from bit 0, and ``tlast`` on the last beat. A packet of zero
bytes is one beat with ``tkeep`` zero and ``tlast`` high.

An output packet is sent the same way. A packet that ends in an error
finishes with one beat of ``tkeep`` zero, ``tlast`` high, ``tuser`` high and
``tdata`` zero (the error beat). Every earlier beat of that packet is full,
except that the beat just before the error beat may be partial. ``tuser`` is
low on every other beat. A successful job with no output byte sends one beat
with ``tkeep`` zero, ``tlast`` high and ``tuser`` low.

2.3 Jobs
--------

The job port writes each job into an 8-entry compress queue or an 8-entry
decompress queue. ``job_ready`` is high only when the queue named by
``job_op`` has room, the number of accepted jobs without completion plus the
unread completions is below CPL_DEPTH, and the block is out of reset. A full
queue of one direction therefore never blocks the other, and no completion is
ever dropped. ``job_ready`` depends on ``job_op`` in the same cycle.

Every accepted job consumes exactly one input packet on its direction's input
stream and produces exactly one output packet on its direction's output
stream and one completion. The error beat and completion of a failed job can
come before the rest of its packet is taken. Within a direction, packets are
taken, output packets are sent and completions are pushed in job order.
Between the directions the order is free. An input stream is ready only while
a job of its direction is being served, so a packet sent without a job waits.

A compress job accepts every length from 0 to 2^24 - 1. A decompress job needs
``job_in_len`` of at least 1, and ``job_out_max`` from 0 to 2^24 - 1.

3 Completions and Status
========================

3.1 Completion record
---------------------

Every job ends with one completion, which holds the fields of the following
table.

==========  =====  ===========================================================
Field       Bits   Value
==========  =====  ===========================================================
TAG         16     ``job_tag``
OP          1      ``job_op``
STATUS      4      code of section 3.2
IN_BYTES    24     the sum of the ``tkeep`` bits over every beat of the job's
                   input packet, saturating at 2^24 - 1
OUT_BYTES   25     bytes sent on the output packet, the error beat excluded
CRC         32     CRC-32 (the gzip polynomial, initial value and final
                   inversion) of the uncompressed bytes: compress, the input
                   bytes of section 4; decompress, the bytes sent
==========  =====  ===========================================================

The largest compressed stream is the stored coding of the input, at most
2^24 - 1 + 5 x ceil((2^24 - 1) / BLOCK_BYTES) bytes, so OUT_BYTES is 25 bits
wide.

3.2 Status codes
----------------

The status codes are listed in the following table. A job reports the first
error in stream order.

=====  ===========  =========  ==================================================
Code   Name         Direction  Cause
=====  ===========  =========  ==================================================
0      OK           both       success
1      LENGTH       decomp.    ``job_in_len`` zero
2      FRAMING      both       the input packet breaks the rules of section 4
3      BLOCK_TYPE   decomp.    BTYPE 3
4      STORED       decomp.    stored LEN not the complement of NLEN
5      HEADER       decomp.    dynamic header check of section 6.3
6      SYMBOL       decomp.    literal/length symbol 286 or 287, distance symbol
                               30 or 31, or bits that match no code
7      DISTANCE     decomp.    distance above the bytes sent so far in the job,
                               or above INF_WINDOW
8      OVERRUN      decomp.    output would pass ``job_out_max``
9      TRUNCATED    decomp.    the input ended before the end of the final block
10     TRAILING     decomp.    a whole byte follows the byte holding the last
                               bit of the final block
=====  ===========  =========  ==================================================

A compress job ends with OK or FRAMING. A decompress job with ``job_in_len``
zero ends with LENGTH, consumes its input packet up to ``tlast`` and sends only
the error beat.

4 Input Framing
===============

The input packet of a job must carry exactly ``job_in_len`` bytes. Each beat is
checked in order against R, the bytes still expected before it, and the first
beat that breaks a rule is the faulty beat. The cases are listed in the
following table, with the use of the faulty beat's bytes by a decompress job.

==================================================  ===========  ===============
Beat (R above zero)                                 Fault        Bytes used
==================================================  ===========  ===============
``tkeep`` not contiguous from bit 0, or zero        yes          no
more ``tkeep`` bits than R                          yes          no
fewer than R bits, ``tlast`` low, ``tkeep`` not     yes          no
all ones
fewer than R bits, ``tlast`` high (early end)       yes          yes
exactly R bits, ``tlast`` low (late end)            yes          yes
exactly R bits, ``tlast`` high                      no, last     yes
fewer than R bits, all ones, ``tlast`` low          no           yes
==================================================  ===========  ===============

For a compress job of zero bytes the packet must be one beat with ``tkeep``
zero and ``tlast`` high. Any other first beat is faulty, and its bytes are not
used. After a faulty beat, the beats up to and including the next beat with
``tlast`` are taken and dropped (none, when the faulty beat has ``tlast``).
The next packet then starts a new job.

A compress job with a faulty beat codes the blocks of section 5.1 that end at
or before the first byte of the faulty beat, sends the whole bytes of their
coding, and ends with the error beat and FRAMING. The final block is never
among them, so no BFINAL block is sent. Its CRC covers the bytes of the beats
before the faulty beat.

A decompress job decodes the bytes of the beats before the faulty beat, and
the faulty beat's bytes where the table says so. Section 6.1 gives the
outcome.

5 Compressed Stream
===================

5.1 Blocks
----------

The input P[0..N-1] of a compress job is cut into blocks of BLOCK_BYTES bytes,
and the last block holds the rest. A job of N bytes has max(1,
ceil(N/BLOCK_BYTES)) blocks, so an empty input gives one empty block. The last
block has BFINAL set. Each block is parsed alone (section 5.2), its symbols
are counted (section 5.3), its codes are built (section 5.4), and it is sent
as stored, fixed or dynamic, whichever is shortest (section 5.5). After the
final block the stream is padded with zero bits to a byte. No match crosses a
block boundary, so every byte of a block is coded in that block exactly once.

5.2 Hash and parse
------------------

The compressor handles one window of eight positions per cycle. Window w
holds positions 8w to 8w + 7 of the job. The parse of block [s, e) follows
from these rules.

1. A position p is eligible when p + 4 <= e. Only eligible positions are
   hashed, looked up and inserted.
2. The hash of p is ((x * 2654435761) mod 2^32) >> (32 - HASH_LOG), where x
   is the little-endian 32-bit word of P[p..p+3]. The bank is hash bits [2:0]
   and the index is hash bits [HASH_LOG-1:3].
3. In each window, a bank is given to the lowest eligible position that asks
   for it. Every other position asking for that bank is dropped. It is
   neither looked up nor inserted, and it is never retried.
4. Each bank holds 2^(HASH_LOG-3) entries of {position mod 2^16, 4 bytes}
   with a valid bit. All valid bits are cleared before the first window of
   each job, and the table is kept across the blocks of a job. A winner reads
   its entry, which holds every write of earlier windows of the job, and then
   writes its own position and bytes there.
5. A winner is qualified when the entry it read is valid, the stored bytes
   equal P[p..p+3], its distance d = (p - stored position) mod 2^16 lies
   from 1 to min(p, DIST_MAX), and P[p-d..p-d+3] equals P[p..p+3].

The parse visits the windows of the block in order and keeps ``next``, the end
of the last match, which is s at the start of the block.

1. When next >= 8w + 8, window w lies inside the current match and nothing
   starts in it.
2. Otherwise the first qualified position p at or after max(next, 8w) in
   window w starts a match. At most one match starts per window.
3. The forward length M is the largest m with P[p+i] = P[p-d+i] for all
   i < m and p + m <= e. M is at least 4.
4. The match is then extended backwards by b bytes, the largest b no larger
   than min(8, p - next, p - s, p - d) with P[p-1-i] = P[p-d-1-i] for all
   i < b. The match starts at p - b with length M + b and distance d.
5. next becomes p + M. The bytes from the previous next up to the match
   start are the literal run of this sequence.
6. After the last window of the block, the final sequence holds the literals
   from next to e and no match.

A match is unbounded in length up to the block end. It is sent as pieces of 3
to 258 bytes, all at its distance: while more than 258 bytes r remain, a piece
of 258 is sent when r - 258 >= 3, and of r - 3 otherwise. The rest is the last
piece.

5.3 Symbol counts
-----------------

The counts of a block are taken over the symbols it sends: one literal/length
symbol per literal byte, one length symbol and one distance symbol per match
piece, and end of block once. Lengths and distances map to symbols and extra
bits by RFC 1951, and length 258 always uses symbol 285.

5.4 Code construction
---------------------

The code lengths of an alphabet of n symbols with counts f[0..n-1] and length
limit L are made by the following steps. The literal/length alphabet has
n = 286 and L = 15, the distance alphabet n = 30 and L = 15, the code-length
alphabet n = 19 and L = 7.

1. A symbol is used when its count is above zero. When fewer than two are
   used, the used symbol and the lowest-numbered other symbol get length 1
   (symbols 0 and 1 when none is used), every other symbol length 0, and the
   remaining steps are skipped.
2. The used symbols are sorted by ascending count, and equal counts by
   ascending symbol number.
3. A Huffman tree is built with two queues. The leaf queue holds the sorted
   symbols, and the node queue starts empty. Each step takes the lighter of
   the two queue heads twice, the leaf when the weights are equal, and
   appends a node whose weight is the sum to the node queue, until one node
   is left. A leaf's depth is the number of nodes above it.
4. bl_count[k] counts the leaves of depth k, where a leaf deeper than L
   counts at L. ``overflow`` is the number of nodes deeper than L, leaves and
   internal nodes alike. While ``overflow`` is above zero:
   find the largest k below L with bl_count[k] above zero, take one from
   bl_count[k], add two to bl_count[k+1], take one from bl_count[L], and take
   two from ``overflow``.
5. Lengths are handed out along the sorted list from its start: the first
   bl_count[L] symbols get L, the next bl_count[L-1] get L - 1, and so on down
   to length 1.
6. Codes are canonical by RFC 1951, and each is sent from its most
   significant bit.

The dynamic header sends HLIT = max(257, 1 + the highest literal/length symbol
with a length), HDIST = max(1, 1 + the highest distance symbol with a length),
and the code lengths of both alphabets as one sequence of HLIT + HDIST values,
which is run-length coded as follows. The sequence is cut into maximal runs of
equal values, and a run of value v and length r is sent so:

- v zero: while at least 11 zeros remain, symbol 18 for min(remaining, 138)
  of them. Then, when at least 3 remain, symbol 17 for all of them. Each zero
  still left is sent as symbol 0.
- v above zero: symbol v once, which leaves r - 1 repeats. While at least 3
  repeats remain, symbol 16 for min(remaining, 6) of them. Each repeat still
  left is sent as symbol v.

Runs cross the boundary between the two alphabets. The code-length code is
built from the counts of these symbols by the steps above with L = 7. HCLEN
is the number of entries of the RFC 1951 order (16, 17, 18, 0, 8, 7, 9, 6, 10,
5, 11, 4, 12, 3, 13, 2, 14, 1, 15) up to the last with a nonzero length, and
at least 4.

5.5 Block type
--------------

For a block of B bytes starting at stream bit position q, the sizes in bits
are these, where the sums run over the counts of section 5.3 and extra bits
are counted with their symbols.

- Stored: 3 + ((8 - (q + 3) mod 8) mod 8) + 32 + 8B.
- Fixed: 3 + the sum of count x (fixed code length + extra bits).
- Dynamic: 3 + 14 + 3 x HCLEN + the sum over the run-length symbols of
  (code-length code length + extra bits) + the sum of count x (dynamic code
  length + extra bits).

The smallest size wins. On equal sizes stored wins over fixed and fixed over
dynamic. An empty input is therefore one final fixed block, the bytes 0x03
0x00.

5.6 Block coding
----------------

A block starts with BFINAL and BTYPE. A stored block is padded with zero bits
to a byte, then sends LEN (B), NLEN and the B bytes. A Huffman block sends,
for each sequence in order, its literals and then its match pieces (length
code and extra bits, distance code and extra bits), and then end of block. A
dynamic block sends HLIT - 257, HDIST - 1, HCLEN - 4, the 3-bit code-length
code lengths in the RFC 1951 order, and the run-length symbols with their
extra bits, before the first sequence. Bits are packed from the least
significant bit of each byte, as RFC 1951 requires.

6 Decompression
===============

6.1 Accepted streams and errors
-------------------------------

A decompress job decodes one raw DEFLATE stream of RFC 1951. Every valid
stream whose distances are at most INF_WINDOW and whose output fits
``job_out_max`` ends OK. The default build therefore accepts every valid
stream. Length symbol 284 with extra value 31 gives length 258, as zlib's
inflate reads it.

Decoding runs over the input bytes that section 4 lets the job use, and stops
at the first error in stream order.

- A symbol whose bits (code and extra bits) reach past the usable bytes ends
  with FRAMING when the packet had a faulty beat, and TRUNCATED otherwise.
- When the final block ends and at least one whole usable byte follows the
  byte that holds its last bit, the job ends with TRAILING. When none follows
  but the packet had a faulty beat, it ends with FRAMING. Otherwise it ends
  with OK.
- Padding bits in the last byte and before stored LEN are not checked.
- A symbol is decoded once its code and all its extra bits are present, so a
  symbol cut off in its extra bits ends with TRUNCATED or FRAMING before any
  check of its value, and a literal or stored byte whose bits are missing
  ends that way even when the output is already full.

On an error, the bytes of every symbol decoded before the failing one have
been sent, and the error beat follows. The job's remaining input is taken up
to ``tlast`` and dropped. A literal byte of a Huffman block and each byte of
a stored block count as one symbol, a length and its distance as one match
symbol.

6.2 Matches and the output limit
--------------------------------

A match is checked when its distance has been decoded. A distance above the
bytes sent so far in the job, or above INF_WINDOW, ends with DISTANCE. Otherwise a
match whose bytes would take the job's output past ``job_out_max`` ends with
OVERRUN, and none of its bytes is sent. A literal or stored byte is sent when
fewer than ``job_out_max`` bytes have been sent, and otherwise ends the job
with OVERRUN. No byte past ``job_out_max`` is ever sent, and no byte of an
earlier job is ever read as match source.

6.3 Headers
-----------

A block header with BTYPE 3 ends with BLOCK_TYPE. A stored block whose LEN is
not the complement of NLEN ends with STORED. A dynamic header ends with HEADER
in each of these cases, checked in stream order:

1. HLIT above 286 or HDIST above 30, checked once the 14 bits of HLIT, HDIST
   and HCLEN are read.
2. A code-length code that is over-subscribed or incomplete, checked once its
   3 x HCLEN bits are read.
3. Symbol 16 as the first length, or a run that passes HLIT + HDIST, checked
   at that symbol.
4. Once all lengths are read: no code for end of block, or a literal/length
   or distance code that is over-subscribed, or incomplete while it has more
   than one code or a code longer than 1 bit. A single code of length 1 is
   accepted (its other bit pattern is a SYMBOL error when met), and a
   distance code with no lengths at all is accepted (every distance symbol is
   then a SYMBOL error).

A header cut off by the end of the usable input ends with TRUNCATED or
FRAMING by section 6.1, before any check that needs the missing bits.

7 Cycle Bounds
==============

Every job ends with exactly one completion. With the input offered in every
cycle, the output always ready and no earlier job of the same direction in
flight, the completion is pushed within the following bounds, counted from the
cycle in which the job's first input beat is taken.

==========  ===================================================================
Direction   Bound in cycles
==========  ===================================================================
compress    16,384 + ``job_in_len`` + the beats of the input packet
decompress  1,024 + 128 x ``job_in_len`` + 2 x OUT_BYTES + the beats of the
            input packet
==========  ===================================================================

Decoding never reads input past ``job_in_len``. A hostile stream never stops
the decoder, because every decoder cycle either consumes input bits, sends
output bytes, or belongs to a block header whose work is bounded by its own
bits.

8 Registers
===========

The registers are 32 bits wide at 12-bit byte addresses. Address bits [1:0]
are ignored. Every access completes with OKAY, and every undefined address
reads zero. Bits that no field names read zero and ignore writes. A write
needs its address and data, in either order or in the same cycle, and takes
effect in the cycle after both have been taken. The write address and write
data channels each take at most one transfer every two cycles. The read
channel takes a read in every cycle in which the read data channel is free,
and its data is valid in the next cycle. The registers are listed in the
following table.

======  ============  ======  ==============================================================
Offset  Name          Access  Fields
======  ============  ======  ==============================================================
0x000   ID            RO      0x41444631
0x004   VERSION       RO      0x00010000
0x008   PARAM         RO      [7:0] HASH_LOG, [15:8] BLOCK_LOG, [23:16] DEF_WINDOW_LOG,
                              [31:24] INF_WINDOW_LOG
0x010   CTRL          RW      [0] CMP_EN (reset 1), [1] DEC_EN (reset 1),
                              [9:8] IRQ_EN (reset 0)
0x014   STATUS        RO      [0] READY, [1] CMP_BUSY, [2] DEC_BUSY,
                              [12:8] CPL_COUNT, [19:16] CMP_QUEUE, [27:24] DEC_QUEUE
0x018   IRQ_STATUS    W1C     [0] CPL, [1] ERR
0x020   CPL0          RO      head completion: [0] VALID, [1] OP, [7:4] STATUS,
                              [31:16] TAG
0x024   CPL1          RO      head completion: [23:0] IN_BYTES
0x028   CPL2          RO      head completion: [24:0] OUT_BYTES
0x02C   CPL3          RO      head completion: CRC; a read pops the head entry
0x030   JOBS_CMP      RO      compress completions, modulo 2^32
0x034   JOBS_DEC      RO      decompress completions, modulo 2^32
0x044   ERR_COUNT1    RO      completions with code 1, saturating; code n at 0x040 + 4n
...     ...           ...     up to ERR_COUNT10 at 0x068
======  ============  ======  ==============================================================

CMP_EN and DEC_EN stop the start of jobs in their direction when cleared, and
queued jobs wait. A job already started still runs to its completion.
CMP_QUEUE and DEC_QUEUE count queued jobs that have not started. CMP_BUSY and
DEC_BUSY are set from the start of a job until its completion is pushed.
CPL_COUNT counts unread completions. With the queue empty, CPL0 to CPL3 read
zero and a CPL3 read pops nothing. A completion is visible in the CPL
registers and STATUS from the cycle after it is pushed. ``irq`` is high while
any bit of IRQ_STATUS is set together with its IRQ_EN bit. IRQ_STATUS.CPL is
set by every completion, ERR by every completion with a nonzero code.

The outcome of requests that meet in one cycle is given in the following
table.

======================================  ==========================================
Requests in one cycle                   Outcome
======================================  ==========================================
AXI4-Lite read and write, same          both are served, the read returns the
register                                value before the write
CPL3 read and a completion push         both happen, CPL_COUNT is unchanged
CPL3 read of an empty queue and a       the read returns zero and pops nothing,
completion push                         CPL_COUNT goes from 0 to 1
interrupt event and a write-one-to-     the bit stays set
clear of its bit
completions from both directions        both are pushed, compress first
job start and a CTRL write clearing     the job starts only if the enable read 1
its enable                              in the cycle before
======================================  ==========================================

9 Reset
=======

There is one clock domain, so a reset resets the whole block. While ``rst_n``
is low, and for at least the two cycles of the reset synchronizer after it
rises, every ready and every valid output is low and STATUS.READY reads 0. After reset every queue is empty,
every counter is zero and CTRL holds its reset value. A transfer offered in
the first cycle in which a ready is high is accepted normally. A reset in
mid-job drops every job, every partial output packet and every completion
without a trace.
