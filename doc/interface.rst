================================
Addison-CTE Interface Datasheet
================================

1 Overview
==========

Addison-CTE seals and opens tenant records. A seal job takes one plaintext
packet, compresses it with LZ4, pads it to a bucket and encrypts it with
AES-GCM. An open job takes one sealed record, checks its header, decrypts it
into a buffer, verifies the tag and only then decompresses it to the open
output. Both directions share one AES pipeline and one GHASH multiplier, which
give even cycles to the seal path and odd cycles to the open path.

The block has one clock and one active-low asynchronous reset with synchronous
release. All ports are synchronous to ``clk``.

The build parameters are set per file list and are listed in the following
table.

=================  ===========  =========  ==========================================
Parameter          Default      Range      Meaning
=================  ===========  =========  ==========================================
NUM_CTX            64           4 to 64    key contexts
MAX_REC_BYTES      16384        1024 to    largest plaintext record in bytes
                                16384
HASH_LOG           12           10 to 12   log2 of the compressor hash table entries
=================  ===========  =========  ==========================================

The derived constants used below are these.

==================  ==========================================================
Constant            Value
==================  ==========================================================
CTX_W               log2(NUM_CTX)
BUCKET_MAX          MAX_REC_BYTES + 3 rounded up to a multiple of 4096
BUCKET_CODE_MAX     BUCKET_MAX / 64
SEALED_MAX          BUCKET_MAX + 32
GHASH_LANES         2 (reported in PARAM0)
ZEROIZE_CYCLES      16
QUEUE_DEPTH         8 jobs per direction
CPL_DEPTH           16 completion entries
==================  ==========================================================

2 Ports
=======

2.1 Port list
-------------

The ports are listed in the following table. Widths that depend on a build
parameter are given by name.

===================  =====  ===========  ================================================
Port                 Dir    Width        Description
===================  =====  ===========  ================================================
clk                  in     1            clock
rst_n                in     1            asynchronous reset, active low
s_axil_aw*           in     12 address   AXI4-Lite write address (awvalid, awready)
s_axil_w*            in     32 data      AXI4-Lite write data (wstrb ignored, full words)
s_axil_b*            out    2 resp       AXI4-Lite write response, always OKAY
s_axil_ar*           in     12 address   AXI4-Lite read address
s_axil_r*            out    32 data      AXI4-Lite read data, rresp always OKAY
job_valid/ready      in     1            job handshake
job_op               in     1            0 seal, 1 open
job_ctx              in     8            context
job_tag              in     8            job tag, returned in the completion
job_len              in     16           seal: plaintext length L; open: sealed length
job_gran             in     2            seal granule code (0: 64, 1: 256, 2: 1024,
                                         3: 4096)
key_valid/ready      in     1            key load handshake
key_ctx              in     CTX_W        context to load
key_size             in     1            0: AES-128 (key_data[127:0]), 1: AES-256
key_open_only        in     1            1: the context can open but never seal
key_data             in     256          key, byte 0 in bits [7:0]
key_salt             in     96           salt, byte 0 in bits [7:0]
key_seq              in     64           initial sequence number
seal_in_t*           in     64 data      plaintext stream (tvalid, tready, tdata, tkeep,
                                         tlast)
seal_out_t*          out    64 data      sealed record stream (tvalid, tready, tdata,
                                         tkeep, tlast, tuser)
open_in_t*           in     64 data      sealed record stream
open_out_t*          out    64 data      plaintext stream with tuser
irq                  out    1            level interrupt
===================  =====  ===========  ================================================

2.2 Streams
-----------

Every stream uses valid/ready and transfers a beat in a cycle where both are
high. Byte 0 of a beat is ``tdata[7:0]``. ``tkeep`` is all ones on every beat
except the last, where it is contiguous from byte 0. A packet of zero bytes is
one beat with ``tkeep`` all low and ``tlast`` high.

An output packet that ends in an error finishes with one beat of ``tkeep``
zero, ``tlast`` high and ``tuser`` high, and ``tdata`` zero. For a job that
fails before any of its output was sent, that beat is the whole packet. Any
beat before it belongs to the same job and is a prefix of what a successful
job would have sent. ``tuser`` is low on every other beat.

2.3 Jobs
--------

Every accepted job consumes exactly one input packet on its direction's input
stream and produces exactly one output packet on its direction's output stream
and one completion. Within a direction, packets are taken, output packets are
produced and completions are pushed in job order. Between directions the order
is free.

The job port writes each job into an 8-entry seal queue or an 8-entry open
queue. ``job_ready`` is high only when the target queue has room, the number of
accepted jobs without completion plus the unread completions is below
CPL_DEPTH, and the post-reset sweep has ended. An accepted job therefore never
waits on the other direction and no completion is ever dropped.

A failed job still takes its whole input packet up to ``tlast``. Its error
beat and completion can come before the rest of its packet is taken, except
as section 6.1 states. The input stream of a direction is ready only while a
job of that direction is being served, so a packet sent without a job waits.

2.4 Key port
------------

A key load sets the key, key size, salt, open-only bit and initial sequence
number of one context. The port holds one load at a time, and ``key_ready`` is
low while a load is held. The load waits until every job of its context that
was accepted before it (or that is counted before it, see section 8) has
completed, and until every zeroize in progress has passed its bound. The
context then enters LOADING, its key size, salt and sequence number are
written, its round keys and hash powers are computed, and it becomes READY, or
LOCKED for an open-only load. Until LOADING, CTX_STATE shows the old state and
CTX_SEQ the old sequence number, and older seals still take numbers. Jobs of
that context accepted after the load wait at the head of their queue until
setup has ended. Because each queue is served in order, the jobs behind such a
job wait too, whatever their context. A held load also waits while an older
job of its context sits in a queue whose engine is disabled (CTRL). A key load
is never refused. A load whose context is at or above NUM_CTX (possible only
when NUM_CTX is not a power of two) is taken and dropped. Keys are never
readable from any port.

3 Record Format
===============

3.1 Layout
----------

A sealed record is a 16-byte header, the ciphertext of the body, and a 16-byte
tag. Its length is bucket + 32 bytes, so every seal output beat is full.

The header fields are given in the following table. The whole header is the
GCM additional data.

======  ===============  ================================================
Bytes   Field            Value
======  ===============  ================================================
0       version          0x01
1       context          job context
2-3     bucket code      bucket / 64, little-endian
4-7     reserved         zero
8-15    sequence number  64-bit, little-endian
======  ===============  ================================================

The body is the inner length (2 bytes, little-endian, the plaintext length L),
the flag (0x00 raw, 0x01 LZ4), the payload and zero padding up to the bucket.
A raw payload is the plaintext. An LZ4 payload is one LZ4 block whose
decompressed size is exactly L.

3.2 Bucket
----------

The effective granule of a seal job is the larger of the job granule and the
granule floor of its context (register CTX_GRAN at dispatch). The bucket is
3 + payload length rounded up to a multiple of the effective granule. The
payload is LZ4 exactly when the LZ4 block of section 4 is shorter than L, so
records of 0 and 1 bytes are always raw.

3.3 Cryptography
----------------

The IV is the context salt XOR (32 zero bits followed by the sequence number
in big-endian byte order), that is salt byte 4 + i is XORed with sequence byte
7 - i for i from 0 to 7. J0 is IV followed by 0x00000001. Body block j (j from
0) is encrypted with counter inc32 applied j + 1 times to J0. The tag is
GHASH(H, header, ciphertext) XOR E(K, J0) with the standard length block
(128 bits of additional data, bucket * 8 bits of ciphertext), so every record
is a standard AES-GCM message with a 12-byte IV, one block of additional data
and a 16-byte tag.

4 Compression
=============

4.1 Hash and table
------------------

The compressor handles one window of eight positions per cycle. Window w holds
positions 8w to 8w + 7 of the plaintext P[0..L-1]. Its result is fixed by the
following rules, and the sealed bytes follow from them exactly.

1. A position p is eligible when p + 12 <= L. Only eligible positions are
   hashed, looked up and inserted.
2. The hash of p is ((x * 2654435761) mod 2^32) >> (32 - HASH_LOG), where x is
   the little-endian 32-bit word of P[p..p+3]. The bank is hash bits [2:0] and
   the index is hash bits [HASH_LOG-1:3].
3. In each window, a bank is given to the lowest eligible position that asks
   for it. Every other position asking for that bank is dropped. It is neither
   looked up nor inserted, and it is never retried.
4. Each bank holds 2^(HASH_LOG-3) entries of {position, 4 bytes} with a valid
   bit. All valid bits are cleared before the first window of each record. A
   winner reads its entry, which holds every write of earlier windows of the
   same record, and then writes its own position and bytes there.
5. A winner is qualified when the entry it read is valid and the stored bytes
   equal P[p..p+3]. Its reference r is the stored position.

4.2 Parse
---------

The parse visits the windows in order and keeps ``next``, the end of the last
match (0 at the start of a record).

1. When next >= 8w + 8, window w lies inside the current match and nothing
   starts in it.
2. Otherwise the first qualified position p at or after max(next, 8w) in
   window w starts a match. At most one match starts per window.
3. The forward length M is the largest m with P[p+i] = P[r+i] for all i < m
   and p + m <= L - 5.
4. The match is then extended backwards by b bytes, the largest b no larger
   than min(8, p - next, r) with P[p-1-i] = P[r-1-i] for all i < b. The match
   starts at p - b with length M + b and offset p - r.
5. next becomes p + M. The bytes from the previous next up to the match start
   are the literals of this sequence.
6. After the last window, the final sequence holds the literals from next to L
   and no match.

Every sequence is written in standard LZ4 block format (token, literal length
extension, literals, 2-byte little-endian offset, match length extension,
with match length - 4 in the token). The LZ4 length is the sum of those
bytes.

5 Seal Path
===========

5.1 Admission and timing
------------------------

The seal input accepts the first beat of a record only in a seal cycle, and
only when the record's output phase can not overlap the previous record's and
the buffers it needs are free. Every wait falls before the first beat. After
the first beat, every beat offered is taken in the cycle it is offered. This
holds for the packet of every seal job, a failed one too.

The seal latency is counted from the cycle the first seal_in beat is taken to
the cycle the last seal_out beat is taken, with every beat of the input packet
offered back to back and seal_out ready. It is a function of L and the bucket
only, and equals

   latency = 2 * floor(beats(L) / 2) + 2 * (bucket / 16 + 3) + C_SEAL

where beats(L) = max(1, ceil(L / 8)). The first term is even because the
output phase starts in a seal cycle. The latency is the same for every content,
key size, earlier record and open-path load. C_SEAL is given in section 10.

Seal throughput is counted as plaintext bytes per cycle over a run of equal
records offered back to back, from the first input beat of the first record to
the first input beat of the last, with the open path loaded. The open output
rate is counted in the same way, as plaintext bytes per cycle over a run of
equal records opened back to back with open_out ready and the seal path idle,
from the first open_in beat of the first record to the first open_in beat of
the last.

5.2 Output
----------

A successful seal produces the header, the ciphertext and the tag on seal_out,
all beats full, ``tlast`` on the last tag beat. The completion carries the
sealed length. A seal that fails sends the error beat of section 2.2. A seal
whose context is zeroized in its output phase is cut off, and its packet ends
with the error beat.

6 Open Path
===========

6.1 Header and tag gate
-----------------------

The header is checked as soon as it arrives. A record that ends without
decryption (HEADER, a dispatch error, or a packet that ends inside its header)
is reported when its packet has been taken. A wrong version, a context other
than the job's, a bucket code of 0 or above BUCKET_CODE_MAX, a nonzero
reserved byte, or bucket code * 64 + 32 different from the job's sealed length
is a HEADER error. No decryption takes place and the rest of the packet is
taken and dropped.

The ciphertext is decrypted into one of two buffers. The tag is compared
without an early exit, and the verdict is reached a fixed number of cycles
after the last input beat, whatever its outcome (section 10). No byte of a
record reaches open_out before its verdict. A failed verdict (AUTH) produces
the error beat and the completion instead of data, and every buffer word
written for the record is swept to zero before the buffer is used again.
Words that the record did not write keep the plaintext of earlier records,
each of which passed its verdict and was released, until a later record
overwrites them or a reset clears them. An early or late ``tlast`` or a ``tkeep`` other than all
ones is a FRAMING error, and the packet is taken up to ``tlast``.

6.2 Decompression
-----------------

The inner header is checked first. A flag above 0x01, L above MAX_REC_BYTES,
or a raw record with L above bucket - 3 is a FORMAT error. A raw record sends
the first L payload bytes.

An LZ4 payload is decoded from its first byte. The stored payload is
min(bucket - 3, MAX_REC_BYTES) bytes long, and ``out`` counts the bytes
produced so far. Each sequence is decoded as follows, and the first rule that
fails ends the record with an LZ4 error.

1. Read the token. The literal length is token bits [7:4], plus extension
   bytes while the previous one was 255 (when the nibble is 15). The sum
   saturates at MAX_REC_BYTES + 1, and saturation is an error.
2. The literals must lie inside the stored payload and out + literal length
   must not exceed L.
3. The literals are sent. When out equals L, the record ends successfully.
4. Read the 2-byte little-endian offset. Zero, or an offset above out, is an
   error.
5. The match length is token bits [3:0] + 4 plus extension bytes, saturating as
   in step 1. out + match length must not exceed L.
6. The match is sent, and decoding continues with the next token.

Every byte read (token, extension, literal, offset) must lie inside the stored
payload, or the record ends with an LZ4 error. The checks of steps 1 and 2 are
made before any literal of the sequence is sent, and those of steps 4 and 5
before any byte of its match. When an error is found after ``out`` bytes were
produced, the packet carries exactly floor(min(out, L - 1) / 8) full beats of
plaintext (none when L is 0) and then the error beat.

An open whose first two beats carry a full ``tkeep`` and no ``tlast`` reports a
header fault as HEADER even when the packet later has a framing fault.

A successful open sends exactly L bytes and its completion carries L.

7 Errors
========

Every error produces the error beat of section 2.2 and a completion with its
code. The codes are listed in the following table.

=====  ========  ==============  ===============================================
Code   Name      Raised by       Cause
=====  ========  ==============  ===============================================
0      OK        --              success
1      NO_KEY    dispatch        context at or above NUM_CTX, or EMPTY
2      LOCKED    seal dispatch   context LOCKED
3      LENGTH    dispatch        seal L above MAX_REC_BYTES, or open sealed
                                 length not 64k + 32 with 1 <= k <=
                                 BUCKET_CODE_MAX
4      FRAMING   input           tlast early or late, bad tkeep
5      HEADER    open            header check of section 6.1
6      AUTH      open            tag mismatch
7      FORMAT    open            inner header check of section 6.2
8      LZ4       open            decode rule of section 6.2
9      ZEROIZED  any             context zeroized while the job was outstanding
=====  ========  ==============  ===============================================

A job keeps the first error it meets, so a later zeroize does not replace an
AUTH, FRAMING or HEADER code. The dispatch checks are made in the order
NO_KEY, LOCKED, LENGTH, ZEROIZED.
A job killed by a zeroize skips the NO_KEY and LOCKED checks, so it ends
ZEROIZED, or LENGTH when its length is out of range. A job with a dispatch
error takes no sequence number.

8 Contexts, Keys and Zeroize
============================

8.1 Context states
------------------

Each context has a state, shown in the following table with its effect on
jobs at dispatch.

=========  ==============  ==========  ============================================
State      Seal job        Open job    Left by
=========  ==============  ==========  ============================================
EMPTY      NO_KEY          NO_KEY      key load
LOADING    waits           waits       setup done (READY or LOCKED), zeroize
READY      runs            runs        zeroize, wrap (LOCKED), key load
LOCKED     LOCKED          runs        key load, zeroize
=========  ==============  ==========  ============================================

Every context is EMPTY after reset, with sequence number zero.

8.2 Sequence numbers
--------------------

A seal job takes its context's sequence number at dispatch, and the number is
incremented. A number, once taken, is never reused, even if the job fails. A
seal that takes the value 2^64 - 1 succeeds and locks the context, and
CTX_SEQ then reads all ones. A key load
sets the sequence number to ``key_seq``. A key load that can seal (open-only
bit clear) must bring a key that has never been used for sealing. The key
vault is responsible for this, because the block keeps no record of keys after
a zeroize or a reset. A load with ``key_open_only`` set gives a context that
opens stored records and never seals.

8.3 Meeting requests
--------------------

The outcome of requests that meet on one context or resource in one cycle is
given in the following table.

====================================  ============================================
Requests in one cycle                 Outcome
====================================  ============================================
key load and job, same context        the load is first, the job uses the new key
zeroize and job acceptance, same      the zeroize is first, the job is not
context                               killed and sees EMPTY at dispatch
zeroize and dispatch, same context    the zeroize is first, the job ends ZEROIZED
zeroize and key load, same context    the zeroize is first, the load is taken
                                      after it
AXI4-Lite read and write, same        both are served, the read returns the value
register                              before the write (a read held while an
                                      earlier read response waits is served
                                      later and can return the new value)
seal and open blocks at the AES core  never meet: seal uses even cycles, open odd
completions from both directions      both are pushed, seal first
====================================  ============================================

8.4 Zeroize
-----------

A zeroize names one context through the ZEROIZE register. In the cycle it is
accepted, the context becomes EMPTY. Every job of that context that is
outstanding (queued, dispatched or in flight) ends with ZEROIZED, except a job
whose last output beat is already queued for its output port, which completes
normally. A seal in its output phase is cut off with the error beat. The
context's salt, key size and sequence number are cleared, and its granule
floor is kept. An open whose plaintext was written has the buffer words
written for it swept to zero. A held key load for that context is dropped. Within ZEROIZE_CYCLES of acceptance no copy of the context's key
material remains anywhere in the block (round keys, hash powers, salt, key
size, lane powers and tag masks of its jobs, round-key read registers, setup
registers), and no block of that context leaves the AES core or the GHASH
unit. A zeroize during LOADING aborts the setup. IRQ_STATUS.ZEROIZE_DONE is set
when the bound has passed.

9 Registers
===========

The registers are 32 bits wide at 12-bit byte addresses. Address bits [1:0]
are ignored. Every access completes with OKAY, and every undefined address
reads zero. Bits that no field names read zero and ignore writes. A write
takes effect in the cycle after both its address and data have been taken and
a response slot is free. The ZEROIZE write is accepted in that cycle. Reads
served 1 to 15 cycles after acceptance see ZEROIZE_BUSY, and reads from 16
cycles after acceptance on see ZEROIZE_DONE. STATUS.KEY_BUSY is set while
any key load is held, and CTX_STATE.LOAD_PENDING while a load for the selected
context is held. A write needs its
address and data, in either order or in the same cycle, and the response
follows. A read and a write are served independently. The registers are
listed in the following table.

======  ============  ======  ==============================================================
Offset  Name          Access  Fields
======  ============  ======  ==============================================================
0x000   ID            RO      0x41444531
0x004   VERSION       RO      0x00010000
0x008   PARAM0        RO      [7:0] NUM_CTX, [15:8] HASH_LOG, [23:16] GHASH_LANES,
                              [31:24] ZEROIZE_CYCLES
0x00C   PARAM1        RO      [31:0] MAX_REC_BYTES
0x010   CTRL          RW      [0] SEAL_EN (reset 1), [1] OPEN_EN (reset 1),
                              [11:8] IRQ_EN (reset 0)
0x014   STATUS        RO      [0] READY, [1] KEY_BUSY, [2] ZEROIZE_BUSY,
                              [12:8] CPL_COUNT, [19:16] SEAL_QUEUE, [27:24] OPEN_QUEUE
0x018   IRQ_STATUS    W1C     [0] CPL, [1] ERR, [2] ZEROIZE_DONE, [3] SETUP_DONE
0x020   CPL0          RO      head completion: [0] VALID, [1] OP, [7:4] ERR, [15:8] TAG,
                              [23:16] CTX; a read does not pop
0x024   CPL1          RO      head completion: [15:0] LEN, zero for a failed job; a read
                              pops the head entry
0x030   CTX_SEL       RW      [7:0] selected context
0x034   CTX_GRAN      RW      [1:0] granule floor of the selected context (reset 0)
0x038   CTX_STATE     RO      [1:0] STATE, [4] KEY_SIZE, [5] LOAD_PENDING
0x03C   CTX_SEQ_LO    RO      next sequence number, bits [31:0]
0x040   CTX_SEQ_HI    RO      next sequence number, bits [63:32]
0x050   ZEROIZE       WO      a write with bit 31 set zeroizes context [7:0]
0x064   ERR_COUNT1    RO      completions with code 1, saturating; code n at 0x060 + 4n
...     ...           ...     up to ERR_COUNT9 at 0x084
======  ============  ======  ==============================================================

SEAL_EN and OPEN_EN stop dispatch in their direction when cleared, and queued
jobs wait. A job already handed to its path still runs. SEAL_QUEUE and
OPEN_QUEUE count queued jobs that have not yet been handed over. The write
address and write data channels each take at most one transfer every two
cycles. The read channel takes a read in every cycle in which the read data
channel is free, and serves it in that cycle, so its data is valid in the next. A completion is visible
in CPL0, CPL1 and STATUS from the cycle after it is pushed. With the queue
empty, CPL0 and CPL1 read zero and a CPL1 read pops nothing. A CPL1 read in
the cycle of a completion push pops the head entry, if there is one, and the
pushed entry stays, so CPL_COUNT is unchanged, or goes from 0 to 1 when the
queue was empty. An interrupt event in the same cycle as a write-one-to-clear
of its bit leaves the bit set. A zeroize does not change the granule floor. A job whose context is at or above
NUM_CTX is counted against context ``job_ctx mod 2^CTX_W`` for the ordering of
key loads, and ends NO_KEY. A CTX_SEL value at or above NUM_CTX selects nothing, and the
context window then reads zero and ignores writes. A ZEROIZE write naming a
context at or above NUM_CTX is ignored. ``irq`` is high while any bit of
IRQ_STATUS is set together with its IRQ_EN bit. IRQ_STATUS.CPL is set by every
completion, ERR by every completion with a nonzero code, and SETUP_DONE at the
end of every key setup.

10 Timing
=========

The fixed cycle counts are given in the following table. They are measured by
``make test``.

====================  ==========================================================
Constant              Meaning
====================  ==========================================================
C_SEAL                57, seal latency constant of section 5.1
C_VERDICT             55, last open_in beat to the release of the record to
                      the decompressor, pass or fail
C_STATUS              62, last open_in beat to the error beat of a failed
                      record and to the first beat of a passing raw record,
                      L = 0 included (tests ``open_verdict_timing`` and
                      ``open_status_short``). The
                      first beat of a passing LZ4 record follows when
                      decompression has formed it, at least one cycle after
                      C_STATUS.
C_READY               69 at the default build. A transfer offered from the
                      release of ``rst_n`` on is taken at rising edge 69
                      after it (NUM_CTX cycles of key-slot sweep and the
                      reset synchronizer).
C_OPEN_READY          259 at the default build and 67 at the minimum build,
                      min(MAX_REC_BYTES/16, 256) + 3. A beat offered on
                      open_in from the release of ``rst_n`` on is taken at
                      rising edge C_OPEN_READY after it, once both open
                      buffers are cleared.
====================  ==========================================================

C_VERDICT and C_STATUS hold when the previous record's last open_out beat was
taken at most 54 cycles after the record's last open_in beat. Otherwise the
release waits until the cycle after that beat, and the error beat or the first
beat of a passing raw record is offered 7 cycles after the release. C_STATUS
counts to the cycle in which the beat is offered, and the beat is taken in
that cycle when ``open_out_tready`` is high.

11 Reset
========

There is one clock domain, so a reset resets the whole block. While ``rst_n``
is low, and after it until the key-slot sweep has ended, every ready and every
valid output is low. Every context is then EMPTY, every queue is empty and
every sequence number is zero. A transfer offered in the first cycle after the
sweep is accepted normally. ``open_in_tready`` stays low for longer, until
both open buffers have been cleared, C_OPEN_READY cycles after the release.
Every buffer word then reads zero, so no plaintext of a record that was open
at the reset survives it. Jobs can be taken during the clear. STATUS.READY reads 1 once the sweep has ended,
and it cannot be read as 0 because the AXI4-Lite readies are low until then.

After a seal packet ends early (FRAMING), ``seal_in_tready`` stays low for as
many cycles as the job's length still expected beats, from the cycle after the
early ``tlast`` beat, before the next packet is taken.
