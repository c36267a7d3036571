===================================
Addison-CTE Microarchitecture
===================================

1 Design
========

Addison-CTE is built as seven units around one shared AES pipeline and one
GHASH multiplier. The seal path runs from the compressor (ade_lz4c) through the
packer (ade_pack) to the cipher. The open path runs from the open buffer
(ade_obuf) through the cipher back into the open buffer, and then to the
decompressor (ade_lz4d). Job and context control (ade_ctl) owns the job queues,
the context table, the key port, the register file and the slot phase. The
top level (ade_cte_top) holds only the reset synchronizer, the port packing
and the seven unit instances.

The build parameters come from the package (ade_pkg) and are set per file
list. The default build has NUM_CTX = 64, MAX_REC_BYTES = 16384 and
HASH_LOG = 12, and every figure in this document is for that build unless it
is given as a formula.

2 Units
=======

The units and their submodules are listed in the following table. Every
submodule sits in the unit's own folder under rtl/ and is named in the unit's
file list.

==========  ==================  ==============================================
Unit        Submodule           Function
==========  ==================  ==============================================
ade_ctl     ade_ctl_jobq        8-entry job queue with kill and load marks
                                (one for seal, one for open)
\           ade_ctl_ctx         context table of state, key size, salt,
                                sequence number and granule floor
\           ade_ctl_key         held key load, outstanding-job count per
                                context, load phases
\           ade_ctl_regs        register decode, zeroize command,
                                interrupt, error counters
ade_lz4c    ade_lz4c_seal_in    seal input, framing check, record table, end
                                pulse timing
\           ade_lz4c_hist       two history buffers of four 8-byte word banks
\           ade_lz4c_hash       window hash pipeline and bank arbitration
\           ade_lz4c_table      hash table banks, valid flops, qualification
\           ade_lz4c_parse      one-window-per-cycle match parser
\           ade_lz4c_emit       sequence emitter, literal masks, LZ4 length
\           ade_lz4c_litq       literal byte queue with a 16-byte window
ade_pack    ade_pack_seqbuf     two sequence banks and decoded sequence window
\           ade_pack_form       LZ4 byte formation and leftover join into
                                16-byte staging words
\           ade_pack_sched      admission, record table, output schedule
\           ade_pack_issue      raw and staging reads, block formation, AES
                                requests
\           ade_pack_out        sealed record writer, output FIFO, seal_out
ade_aes     ade_aes_round       one round in two pipeline stages (14 used)
\           ade_aes_rkey        round-key cache and read register (15 used)
\           ade_aes_keyexp      iterative key expansion into the caches
\           ade_aes_hcalc       iterative datapath for H = E(K, 0)
\           ade_aes_sbox,       S-box and ShiftRows/MixColumns
            ade_aes_mix
ade_ghash   ade_ghash_mul       pipelined GF(2^128) multiplier
\           ade_ghash_lanes     lane sets, tag masks and tags of one stream
                                (one for seal, one for open)
\           ade_ghash_pow       serial computation of H^1 and H^2
ade_obuf    ade_obuf_in         open input, header check, block issue queue
\           ade_obuf_wr         plaintext realignment and buffer writes
\           ade_obuf_gate       tag compare, verdict, release, zero sweep
\           ade_obuf_ram        buffer RAM with post-reset clear
ade_lz4d    ade_lz4d_parse      payload fetch and LZ4 sequence parser
\           ade_lz4d_segq       segment queue, two pushes and three pops
\           ade_lz4d_fetch      output history and far-match read-ahead
\           ade_lz4d_copy       copy engine and output beat assembly
\           ade_lz4d_out        open output queue and completion
==========  ==================  ==============================================

The common library (rtl/common) holds the RAM wrapper ade_ram_1r1w, the FIFO
ade_fifo, the skid buffer ade_skid, the reset
synchronizer ade_rst_sync, the slot sweep and zeroize clear sequencer
ade_slot_clear shared by the AES core and the GHASH unit, the macro
simulation models and the checker bound into ade_fifo and ade_skid. The AES
leaf modules ade_aes_sbox and ade_aes_mix and the multiplier ade_ghash_mul
are placed there too, because the memory-encryption controller instantiates
them as well. It also
holds two parts that the control units of both blocks use. The AXI4-Lite
port ade_axil_port holds the channel handshakes, the write address and data
registers and the read data register, and gives the unit one write and one
read strobe with their word addresses. The unit keeps its own register map
and decode. The completion queue ade_cplq has one push port for each
direction and a parameter for the entry width. ade_ctl stores the full job
context of 8 bits above each completion in its 16 entries. Each of the two
carries a checker of its own (ade_axil_port_chk and ade_cplq_chk).

3 Slot Schedule
===============

ade_ctl drives ``ctl_all_seal_slot``. It is 1 in the first cycle after the
synchronized reset is released and toggles every cycle after that, so the
seal slot falls on even cycles and the open slot on odd cycles. The slot runs
during the post-reset sweep as well.

The use of the two slots is shown in the following table.

==========================  ====================  ============================
Event                       Seal slot (even)      Open slot (odd)
==========================  ====================  ============================
AES request accepted        ``pack_aes_req``      ``obuf_aes_req``
AES response leaves         seal response         open response
GHASH takes a block         seal response         open response
Packer schedule decision    every decision        never
obuf issue queue pop        every pop             never
seal_in first beat          accepted              never
==========================  ====================  ============================

AES_LAT is even, so a response leaves in the slot of its request, and the
GHASH unit sees the two streams in alternate cycles. The packer decides in a
seal slot for a request REQ_LAT (4) cycles later, which is again a seal slot.
The open buffer pops its issue queue in a seal slot into a request register
that the core samples in the following open slot. The AES core selects the
request of the slot's own stream and ignores the other one.

4 Inter-Unit Interfaces
=======================

The interfaces between the units are listed in the following table. All of
them are synchronous to ``clk``. A pulse named ``*_valid`` without a ready
partner must be taken in its cycle.

=====================  ===========  =========================================
Interface              Kind         Timing and rule
=====================  ===========  =========================================
ctl_lz4c_job           valid/ready  one seal_job_t per dispatched job in job
                                    order, and lz4c holds at most one job
                                    that has not started
ctl_obuf_job           valid/ready  one open_job_t per dispatched job
lz4c_pack_cand         level        length and granule of the held job while
                                    its packet has not started
pack_lz4c_admit        flop         allows the first beat of the held job
lz4c_pack_start        pulse        in the cycle the first beat is taken,
                                    with the job and history buffer
lz4c_pack_end          pulse        exactly LZ4C_DRAIN cycles after the last
                                    beat was taken, with seal_rec_t
lz4c_pack_seq          valid/ready  lz4_seq_t, one ``last`` sequence per
                                    record that started without error
lz4c_pack_lit          window       up to 16 oldest literal bytes, popped by
                                    ``pack_lz4c_lit_pop`` in the same cycle
pack_lz4c_raw          read         16 body bytes of a raw record, RAW_RD_LAT
                                    (2) cycles after the request
pack_lz4c_hist_free    pulse        returns a history buffer at the end of
                                    its output phase
pack_aes_req           pulse        seal slot only, aes_req_t
obuf_aes_req           pulse        open slot only, aes_req_t
aes_seal_rsp,          pulse        exactly AES_LAT after the request,
aes_open_rsp                        sideband unchanged
ctl_aes_key            valid/ready  one aes_key_t per key setup
aes_ghash_h            pulse        {ctx, H} at the end of the key expansion
ghash_ctl_setup_done   pulse        H powers written, context may go READY
ghash_pack_tag,        pulse        exactly TAG_LAT after the last hashed
ghash_obuf_tag                      block left the AES core
obuf_lz4d_rel          valid/ready  open_rel_t per open job in job order,
                                    errors included
lz4d_obuf_rd           read         one 16-byte word, OBUF_RD_LAT (2) cycles
                                    after the request
lz4d_obuf_free         pulse        returns a released buffer
pack_ctl_cpl,          pulse        in the cycle the last beat is taken on
lz4d_ctl_cpl                        seal_out or open_out
ctl_all_zeroize        pulse        context to zeroize, to every unit
aes_ctl_sweep_done,    level        high for good once the post-reset sweep
ghash_ctl_sweep_done                of the unit has ended
=====================  ===========  =========================================

The completion carries CTX_W context bits. ade_ctl keeps the full 8-bit job
context of every outstanding job in one small FIFO per direction and puts it
back into the completion queue entry.

5 Fixed Latencies
=================

The fixed latencies are given in the following table. The first four are
set in the package by the unit that produces them. The AES core and the GHASH
unit stop elaboration when their pipeline depth does not match the constant,
and the compressor checker asserts the end pulse timing.

=============  =====  ========================================================
Constant       Value  Span
=============  =====  ========================================================
LZ4C_DRAIN     15     last seal_in beat taken to ``lz4c_pack_end_valid``
AES_LAT        32     AES request to response (3 entry stages, 28 round
                      stages, output register), AES-128 and AES-256 alike
TAG_LAT        5      last hashed block out of the AES core to the tag
GHASH_LANES    2      lanes per lane set, from a product that is ready three
                      cycles after its input XOR
VERDICT_LAT    55     last open_in beat to ``obuf_lz4d_rel_valid``, defined
                      as AES_LAT + TAG_LAT + 18 (the compare result is fixed
                      two cycles earlier)
RAW_RD_LAT     2      raw read request to data
OBUF_RD_LAT    2      open buffer read request to data
STATUS_LAT     7      release of a record to the decompressor to the first
                      open_out beat of a failed or raw record, defined as
                      OBUF_RD_LAT + 5
OUT_OFFSET     5      end of compression to the J0 request (packer)
REQ_LAT        4      packer decision to AES request
=============  =====  ========================================================

The verdict timer starts when the last beat of an opened record is taken, and
the verdict cycle depends on neither the tags, the error nor the buffer
contents. A record that ends without decryption (header error, or a packet
that ends before its header) needs no verdict and is released at the end of
its packet.

6 Seal Output Schedule
======================

6.1 Output phase
----------------

The output phase of a record issues one block in every seal slot, in this
order: J0 (counter J0, data zero, ``mask`` set, not hashed), the header (pass,
hashed), bucket/16 body blocks (counter inc32 applied 1 + j times, hashed) and
the length block (pass, hashed, ``last``). The phase takes
2 x (bucket/16 + 3) cycles. The i-th hashed block of n = bucket/16 + 2 uses
the power min(GHASH_LANES, n - i).

The schedule makes one decision in each seal slot, for the request REQ_LAT
cycles later, and takes the records in order. The record at the head of the
record table is decided once the previous phase has ended. A good record's J0
is decided in the first seal slot after its end pulse. A record that failed,
or was killed before its phase, is decided as one error item in place of the
phase, and the item becomes its error beat. That item is also decided in the
first seal slot after the end pulse, except for a record that failed at
dispatch. Such a record takes nothing from its end pulse, so its error item
may be decided in the cycle of the pulse itself when that cycle is a seal slot.

A body block is the 3-byte prefix joined to the payload, read from the staging
buffer for an LZ4 record or from the history buffer for a raw record, then
zeros. The length block carries 128 and bucket x 8 as 64-bit big-endian
values. The J0 block leaves the core only as the tag mask and is never
written to seal_out. The length block reserves the output FIFO slot in which
the writer places the tag, so the next record's header can never pass it.

Every block other than J0 reserves an output FIFO entry when it is decided.
The decision waits until the FIFO count plus the reservations leaves room, so
seal_out backpressure stalls the schedule and never the AES pipeline. The
output FIFO holds OUT_DEPTH entries of one 16-byte block each, where
(REQ_LAT + AES_LAT + TAG_LAT)/2 + 4 = 24 is rounded up to a power of two
(32), and seal_out sends each entry as two beats.

6.2 Admission
-------------

The packer drives ``pack_lz4c_admit`` from a flop. It is set while a
candidate is offered and all of these hold:

* no record starts in the same cycle,
* one of the four packer record slots is free,
* a staging buffer is free and the former FIFO has room,
* the candidate's output phase would start no earlier than the previous
  record's phase ends and its output has left seal_out.

The packer keeps ``free_in_q``, the cycles left until the newest record's
phase ends. At a good start it is loaded from the worst case, which is the
raw bucket of that record's length and granule. At its end pulse it is
reloaded from the real bucket. It holds still while that record may still
take input beats, so a gap in the previous packet can not make two phases
overlap. A candidate's phase would start at
1 + ceil_even(beats(L) - 1 + LZ4C_DRAIN + OUT_OFFSET) cycles, where
beats(L) = max(1, ceil(L/8)).

The plan behind ``free_in_q`` assumes that seal_out is ready. The packer
also keeps ``slip_q``, the cycles by which the output has fallen behind that
plan since the newest good record started. It grows by one in every cycle in
which seal_out holds a beat and by two for every seal slot in which a full
output FIFO held back an item. It counts down once ``free_in_q`` is zero and
clears when the schedule, the reservations and the output FIFO are empty. A
candidate is admitted only when its phase would start no earlier than
``free_in_q`` + ``slip_q`` cycles from now, with 4 cycles more while the
output FIFO is within one entry of full, and never in a cycle in which
seal_out holds a beat. A record whose seal_out is ready from its first beat
on therefore has the latency of section 6.3. Under backpressure the two
terms are added, so admission can wait longer than the output needs.

The compressor takes the first beat only when the admit is set, the cycle is a
seal slot, the previous record has left the window pipeline, one of its two
record slots is free and, for a job without error, a history buffer is free.
Every wait therefore falls before the first beat.

6.3 Seal latency
----------------

With the first beat taken in cycle 0, every beat offered back to back and
seal_out ready, the times are given in the following table (b = beats(L),
B = bucket/16).

=================================  ==========================================
Event                              Cycle
=================================  ==========================================
last beat taken                    b - 1
``lz4c_pack_end_valid``            b + 14
J0 decision                        2 floor(b/2) + 16 (first seal slot after
                                   the end pulse)
length block decision              J0 decision + 2 (B + 2)
length block response              decision + REQ_LAT + AES_LAT
tag written to the output FIFO     response + TAG_LAT
last seal_out beat taken           tag write + 2
=================================  ==========================================

The latency is therefore 2 floor(b/2) + 2 (B + 3) + 57 cycles for every
content, key size and open-path load.

7 Memories
==========

The RAM wrapper ade_ram_1r1w keeps an array of up to 4,096 bits in flops.
Above that, it tiles fakeregfile macros (64x64 or 32x46), and the open
buffer's own wrapper ade_obuf_ram tiles fakeram7 macros (256x256, 128x64,
256x32 or 2048x39). Each wrapper
picks the shape whose tiling has the smallest total LEF area and takes the
larger tile on a tie. Unused width is padded, and unused rows of the read
select return zero. An ade_fifo above 4,096 bits keeps its storage in an
ade_ram_1r1w of the same depth with two output registers beside it.

The memories of the default build are listed in the following table, with
their shape in words by bits. The history buffers are two buffers of four
banks each.

=================  ======  =========  ==========  ===========================
Memory             Unit    Instances  Shape       Implementation per instance
=================  ======  =========  ==========  ===========================
history bank       lz4c    8          512 x 64    8 fakeregfile_64x64
hash table bank    lz4c    8          512 x 46    16 fakeregfile_32x46
hash table valid   lz4c    1          8 x 512     flops
sequence queue     lz4c    1          2048 x 47   32 fakeregfile_64x64
literal queue      lz4c    2          1032 x 68   66 fakeregfile_32x46
sequence bank      pack    2          528 x 47    9 fakeregfile_64x64
staging buffer     pack    2          1024 x 128  32 fakeregfile_64x64
output FIFO        pack    1          24 x 165    flops
round-key cache    aes     15         64 x 128    2 fakeregfile_64x64
data line          aes     1          32 x 128    flops (4,096 bits)
H powers           ghash   2          64 x 128    2 fakeregfile_64x64
open buffer        obuf    2          1024 x 128  16 fakeram7_256x32 (1RW)
output history     lz4d    2          1024 x 64   16 fakeregfile_64x64
=================  ======  =========  ==========  ===========================

The default build therefore contains 244 fakeregfile_64x64, 260
fakeregfile_32x46 and 32 fakeram7_256x32 tiles. The 128x64 register file is
not used, because its signal pins sit closer to its M4 power rails than the
M4 end-of-line spacing, and the router left violations around every one of
them. The job queues, completion
queue, context table, segment and fetch queues and every other FIFO are
flops. The open buffer is the only one-port memory. Its wrapper writes
every tile at once in the post-reset clear. Its writer, its zero
sweep and the decompressor's reads never own one buffer at the same time, so
the port has no arbiter.

8 Kill and Zeroize
==================

8.1 Broadcast
-------------

A ZEROIZE register write takes effect in the cycle the register file
executes it, which is the cycle after both its address and data were taken.
In that cycle ade_ctl pulses ``ctl_all_zeroize_valid`` with the context, sets
the context EMPTY and clears its salt, key size and sequence number. A job
or block of that context that arrives at a unit in the pulse cycle is treated
as already present. STATUS.ZEROIZE_BUSY is held by a 15-stage shift register
after the pulse, and IRQ_STATUS.ZEROIZE_DONE is set ZEROIZE_CYCLES (16)
cycles after it.

8.2 Action per unit
-------------------

The action of each unit on the broadcast is given in the following table.

=========  ==================================================================
Unit       Action
=========  ==================================================================
ade_ctl    Sets the kill bit of every queued job of the context. Turns a job
           waiting in a dispatch register into ZEROIZED. Clears the IV in
           the seal dispatch register, whether or not the compressor has
           taken the job. Drops a held key load of the context and clears
           the load marks. A job accepted in the pulse cycle is written
           without a kill bit.
ade_lz4c   Turns the held job into ZEROIZED if its packet has not started,
           and clears the IV of the held job in either case. A record
           already started runs to its end pulse unchanged.
ade_pack   Marks the record killed and clears its IV, and clears the IV of
           every record slot, item and issue stage register that holds the
           context, valid or not. A killed record before
           its phase leaves one error item. In its phase the schedule issues
           one error item and ends the phase. The issue stages drop items of
           the context, and the writer stops pushing its blocks, so the
           packet ends with the error beat after the beats already queued.
ade_aes    Kills every block of the context at entry, in the entry stages and
           at the last stage (``kill`` set, ``din`` and ``dout`` zero). The
           next cycle writes zero into the context's entry of all 15
           round-key caches and then re-reads it, so the macro output latch
           holds no key. Clears the loaded and key-size flags, aborts a setup
           of the context and suppresses its ``aes_ghash_h_valid``.
ade_ghash  Kills arriving blocks of the context, writes zero into both
           power entries and re-reads them, aborts the power computation,
           suppresses ``ghash_ctl_setup_done``, and clears the lanes and
           masks of the context's records, whose tags leave with ``kill``
           set and zero value.
ade_obuf   Zeroes the counter and data of queued blocks of the context. Keeps
           only a length block whose header went out, so the lanes see the
           record end. Moves the current packet to drain, clears salt and
           IV, sets ZEROIZED on its records, and sweeps a buffer of a killed
           record when it is freed.
ade_lz4d   A release of the context in the pulse cycle ends ZEROIZED. A
           running record stops and ends with the error beat, unless its
           final beat is already queued.
=========  ==================================================================

Key material is cleared outside zeroize as well. The held key in ade_ctl is
cleared once the core has taken it, and the salt and sequence once the setup
starts. The round-key read registers and the GHASH operand registers load
zero in any cycle whose slot is empty.

9 Post-Reset Sweep
==================

ade_rst_sync releases the internal reset two clock edges after ``rst_n``
rises. From then on, ade_aes writes zero into one context entry of all 15
round-key caches per cycle, and ade_ghash does the same for both power RAMs.
Both units take the sweep and the zeroize clear from one ade_slot_clear each.
Each sets its sweep-done flag one cycle after the last entry, and ade_ctl
registers the AND of the two flags. Until that register is set, the job,
key and AXI4-Lite ports are not ready. For NUM_CTX = 64 the ports open 69
cycles after ``rst_n`` rises, as the test ``reset_ports`` measures. A zeroize write can not arrive during the
sweep, because the register file is not ready either.

ade_obuf clears both open buffers from the same reset. Each ade_obuf_ram
writes zero into one address of every tile per cycle, so the clear takes one
tile depth (256 cycles at the default build, 64 at the minimum), and
``open_in_tready`` rises 259 and 67 cycles after ``rst_n``. The job, key and
AXI4-Lite ports do not wait for it, and no record can reach a buffer before
its first open_in beat. The write data register of ade_obuf_wr is reset and
loads zero in every cycle without a write, so it holds no plaintext either.

10 Checkers
===========

Each unit has one checker module of concurrent assertions, bound into the
unit at the end of its file. The checkers are listed in the following table.

==================  ===========================================================
Checker             Asserts
==================  ===========================================================
ade_common_chk      FIFO and skid data held while stalled, count and pointers in
                    range, no push when full, no pop when empty, count step
ade_axil_port_chk   channels closed while the ports are disabled, at most one
                    address and one data transfer every two cycles, stable
                    responses, OKAY responses, read data from the cycle of
                    the read
ade_cplq_chk        no push past a full queue, no pop when empty, count step,
                    pointers in range and apart by the count
ade_latch_chk       no RAM output latch holds a word of a zeroized entry
                    ZEROIZE_CYCLES after the broadcast (instanced in the AES
                    and GHASH checkers)
ade_ctl_chk         job conservation and order per direction, ZEROIZED for
                    killed jobs, marked jobs never dispatched, no dispatch in
                    LOADING, completion reservations, no lost completion,
                    readies low until the sweep ends, stable handshakes, OKAY
                    responses, slot toggle
ade_lz4c_chk        stable handshakes, first beat only admitted and in a seal
                    slot, queue overflow, end pulse exactly LZ4C_DRAIN after
                    the last beat, history buffer ownership, read port use,
                    every offered beat taken once a packet has started
ade_pack_chk        seal_out beat rules, output FIFO room, requests in seal
                    slots, tag in the length block slot, no overlapping phases,
                    no due record held behind another and no first entry
                    queued behind the previous record unless seal_out stalled
                    after the record's first beat, an error item only after
                    its record's end pulse (in the pulse cycle for a dispatch
                    failure) and never in a slot in which the next record
                    is due, hash power sequence, staging read only after write,
                    sequences always taken, one history free and one
                    completion per record in order, no IV of a zeroized
                    context after the bound
ade_aes_chk         request slots, response exactly AES_LAT after the request
                    with unchanged sideband and ``din``, zero data on kill,
                    zeroize clears cache, key size and setup within the bound,
                    round-key and round registers zero in empty slots, cache
                    output latches flushed
ade_ghash_chk       arrival slots, tags exactly TAG_LAT after the last block,
                    zero tag on kill, lane sets used in turn, one setup at a
                    time, zeroize clears powers and suppresses setup done,
                    operand registers zero in empty slots, power cache output
                    latches flushed
ade_obuf_chk        stable handshakes, input ready only with a job, buffer
                    ownership, open-slot requests, fixed AES and tag latency,
                    no keystream block after a zeroize, fixed verdict latency,
                    pass only with a valid tag, sweep before reuse, no buffer
                    use, release or open input before the post-reset clear
                    ends, unwritten words read zero
ade_lz4d_chk        open_out beat rules, output within L and exactly L on
                    success, progress bound, one record at a time, completion
                    on the last beat with its fields, one free per record,
                    payload reads inside the stored payload, first beat of a
                    failed or raw record exactly STATUS_LAT after its release,
                    a pop count equal to the segments the take loop used up,
                    every current-beat lane read from a lane with a source of
                    its own
==================  ===========================================================

11 Borrowed Ideas
=================

Two ideas are taken from the reference documents of a small RISC-V core.

The first is the leftover buffer of the instruction fetch unit, described in
"Hummingbird E200 RISC-V CPU, part 1: instruction fetch", section ift2icb of
the IFU. The fetch unit keeps the upper half of a lane it has read and joins
it to the lower half of the next lane in one cycle. ade_pack_form keeps the
unwritten upper part of the staging word in a leftover buffer and joins it
below the next chunk of LZ4 bytes in one cycle, so a staging word is written
every cycle whatever the byte alignment. ade_obuf_wr uses the same join to
realign plaintext, because payload byte i is body byte i + 3. It holds bytes
3 to 15 of body block w and joins them to bytes 0 to 2 of block w + 1. The
parser of ade_lz4d joins two adjacent 16-byte buffer words and shifts them by
the byte position, so a token and its fields are read in one cycle across a
word boundary.

The second is the bypass FIFO of the same core, described in the E203 blog
index, entries "E203 bypass buffer" and "E203 synchronous FIFO". A beat
passes straight through while the holding register is empty and is parked
there when the output stalls. ade_skid follows that valid/ready discipline
with a ready that comes from the holding register alone, so no ready path
crosses the buffer. The AXI4-Lite read address of ade_ctl passes through
one, so a read is served in the cycle its address is taken while arready
still comes from a flop.
