============================================
Addison-CTE DEFLATE Engine Microarchitecture
============================================

1 Units
=======

The engine is built from seven units under one top level (``ade_dfl_top``),
each in its own folder of ``rtl/dfl``. The compress path runs from the matcher
through the block buffer and the tree builder to the encoder. The decompress
path runs from the decoder to the copy engine. The control unit holds the job
queues, the completion queue and the registers, and is the only unit that both
paths share. The package ``ade_dfl_pkg`` and the CRC-32 step ``ade_dfl_crc``
sit in ``rtl/dfl/base``. The units are listed in the following table.

============  ================  ==========================================================
Unit          Module            Contents
============  ================  ==========================================================
Control       ade_dfl_ctl       AXI4-Lite registers, job queues, completion queue with
                                credit, counters, interrupt
Matcher       ade_dfl_match     deflate input and framing, CRC-32 of the input, history
                                ring, hash pipeline, hash table, parse
Block buffer  ade_dfl_blk       two block buffers (bytes and sequences), symbol counts
Tree builder  ade_dfl_tree      code lengths, run-length coding, canonical codes, block
                                sizes and block type
Encoder       ade_dfl_enc       block and dynamic headers, symbol coding, stored copy,
                                bit packer, deflate output
Decoder       ade_dfl_dec       inflate input and framing, bit window, headers, decode
                                tables, symbol loop
Copy engine   ade_dfl_copy      history ring, literal and match copy, distance and output
                                checks, CRC-32 of the output, inflate output
============  ================  ==========================================================

Every unit takes ``rst_sync_n`` from the top's reset synchronizer as its
``rst_n``. Signals between units are named source_destination_meaning.

2 Transfers Between Units
=========================

2.1 Compress jobs
-----------------

The control unit starts a compress job by handing its length to the matcher
(``ctl_match_job_*``). It withdraws an offer that has not been taken when
CTRL clears the direction's enable, and the same holds for ``ctl_dec_job_*``. The matcher pulses ``match_ctl_done`` with the status
(OK or FRAMING), the input byte count and the CRC once the job's input packet
has been taken up to ``tlast``. The encoder pulses ``enc_ctl_done`` with the
output byte count once the last beat of the job's output packet has been
sent. Both pulses come in job order, and the control unit pairs them into one
completion. The matcher can finish up to two jobs ahead of the encoder, so the
control unit starts a compress job only while fewer than three started jobs
wait for the encoder.

2.2 Matcher to block buffer
---------------------------

The matcher sends beats of type ``mb_beat_t`` with valid/ready. A beat carries
any of a window, a sequence and the end of a block:

- A window is the next 8 input bytes of the block, at word offsets 0, 1, 2
  and on, with ``win_lit`` bit i set when byte i is a literal of the block.
  Bytes past the end of the block are don't care, and their mask bits are
  zero. An empty block has no window.
- Sequences come in parse order. Every block ends with its final sequence
  (``match_len`` zero), even when its literal run is zero, so a block has at
  least one sequence.
- ``blk_end`` comes in the beat that holds the block's last window and last
  sequence, or in a later beat, with ``blk_bytes`` and ``blk_final``.
- ``abort`` ends the job after a framing fault. The block buffer drops every
  window and sequence received since the last ``blk_end``. An abort beat
  carries nothing else.

Every job ends with exactly one beat that has ``blk_final`` or ``abort``.

2.3 Block buffer to tree builder
--------------------------------

When a block has ended, the block buffer offers a ``blk_desc_t`` with
valid/ready. An abort is offered as a descriptor with ``abort`` set, in order.
The counts of the buffer named by ``tree_blk_count_buf`` are shown on
``blk_tree_litlen_count`` and ``blk_tree_dist_count`` from flops. Symbol 256
always counts one. The counts of a buffer hold from the acceptance of its
descriptor until the encoder releases the buffer.

2.4 Tree builder to encoder
---------------------------

The encoder has two table sets. The tree builder writes a set through
``tree_enc_wr_*``, one entry per cycle, and then offers an ``enc_desc_t`` that
names it. Every descriptor names a set, in turn, and the encoder pulses
``enc_tree_set_free`` with the set once it no longer reads it. The tree
builder writes a set only while it is free. The tables of a set are these.

=========  ========  =============================================================
Table      Entries   Entry
=========  ========  =============================================================
LITLEN     286       code bit-reversed for LSB-first packing, and its length
DIST       30        the same
HEADER     up to     the dynamic header after BTYPE, in order: HLIT - 257,
           336       HDIST - 1 and HCLEN - 4 in one 14-bit entry, one entry per
                     code-length code length (3 bits), then one entry per
                     run-length symbol with its extra bits above its code
=========  ========  =============================================================

The LITLEN and DIST tables are written for fixed and dynamic blocks. The
descriptor gives the block type, BFINAL, the buffer, the byte and sequence
counts and the number of HEADER entries. An abort descriptor ends the job's
output with the whole bytes sent so far and the error beat. The encoder
sends BFINAL and BTYPE itself.

2.5 Encoder reads of the block buffer
-------------------------------------

The encoder reads the sequence store and the byte store of one buffer through
``enc_blk_seq_rd_*`` and ``enc_blk_byte_rd_*``. Read data is valid in the
cycle after the read. The byte store returns the 64-bit word at the given
block word offset. The encoder pulses ``enc_blk_release`` with the buffer
after its last read of a block, and the block buffer may then refill it.

2.6 Decompress jobs and tokens
------------------------------

The control unit starts a decompress job by handing its input length and
output limit to the decoder (``ctl_dec_job_*``). The decoder sends tokens of
type ``token_t`` to the copy engine with valid/ready: START with the output
limit, then LIT (1 to 8 bytes) and MATCH (length, distance) tokens in stream
order, then END with the decoder's status. The copy engine checks distances
and the output limit, and raises ``copy_dec_stop`` from the cycle after it
finds an error until the job's END token enters its token queue. The decoder
then stops
decoding, sends END (its status is not used) and drains the input packet.
The decoder pulses ``dec_ctl_done`` with the input byte count once the packet
has been taken up to ``tlast``. The copy engine pulses ``copy_ctl_done`` with
the status, the output byte count and the CRC once the last beat of the
output packet has been sent.

3 Control Unit
==============

3.1 Jobs
--------

The control unit (``ade_dfl_ctl``) writes every accepted job into the
compress queue or the decompress queue, two ``ade_fifo`` of QUEUE_DEPTH
entries. ``job_ready`` is formed from the room of the queue named by
``job_op``, the credit count and the reset release flop. The credit count
goes up when a job is accepted and down when a CPL3 read pops a completion,
and the port closes while it equals CPL_DEPTH. A completion entry is then
always free when a job completes.

The head of each queue is offered to its path while the direction's enable
reads 1 from the CTRL register and the start limits allow it. A start pops
the queue and records the job's tag in an in-flight queue of four entries.
The limits are these.

- A compress job starts only while fewer than three started compress jobs
  wait for ``enc_ctl_done``.
- A job of either direction starts only while its in-flight queue has room,
  which bounds the results that can wait for their partner.

Note that ``ctl_match_job_valid`` and ``ctl_dec_job_valid`` fall without a
transfer when the enable is cleared. A job offered in the cycle in which a
CTRL write clears its enable still starts, because the enable register
changes at the end of that cycle.

3.2 Completions
---------------

Each path reports in job order through two units: the matcher and the
encoder for compress jobs, the decoder and the copy engine for decompress
jobs. Either unit of a pair can report first, so every report waits in a
result queue of four entries until its partner is there. A completion is
formed in the cycle in which both heads are valid, from the in-flight tag
and the two results, and is pushed into the completion queue in that cycle.
A completion therefore reaches the queue one cycle after the later of its
two reports.

The completion queue (the shared ``ade_cplq``) holds CPL_DEPTH records in
flops and has two push ports. When both directions complete in one cycle, the compress record takes
the first free entry. CPL0 to CPL3 show the head, and a CPL3 read of a valid
head pops it. A push and a pop in one cycle leave CPL_COUNT unchanged.

The busy bit of a direction is set while its in-flight queue is not empty,
that is from the start of a job until its completion is pushed. JOBS_CMP
and JOBS_DEC count pushed completions modulo 2^32. ERR_COUNT1 to
ERR_COUNT10 add the completions of each code and saturate at 2^32 - 1. Both
directions can add to one counter in the same cycle.

3.3 Registers
-------------

The register file (``ade_dfl_ctl_regs``) holds the register map and decode,
and its channels are the AXI4-Lite port (``ade_axil_port``) that the record
engine uses too. The write address and write data are each held in a register until the write is
done, which closes their channel and gives at most one transfer every two
cycles. The write is performed in the cycle after both registers are full,
provided the response register is free. The read address passes a bypass
skid buffer, so a read is served in the cycle its address is taken whenever
the read data register is free, while ``arready`` comes from a flop.

A read and a write of one register in the same cycle return the value
before the write. IRQ_STATUS is set by completions in the cycle they are
pushed, and a new event wins over a write-one-to-clear of its bit. ``irq``
is the OR of the set bits under their IRQ_EN bits, from flops.

3.4 Reset
---------

Every ready output is low while the unit's reset is low and in the first
cycle after it ends. The unit takes the reset synchronizer's output, so at
the block ports the readies stay low for three cycles after ``rst_n`` rises.
Every queue and counter is reset, and CTRL returns to CMP_EN and DEC_EN
set.

3.5 Timing
----------

The figures of the following table hold when no limit or enable holds a
job back.

==============================================  ===================================
Figure                                          Value
==============================================  ===================================
jobs accepted per cycle                         1
job accepted to offered to its path             1 cycle
later report of a pair to completion in queue   1 cycle
completion in queue to CPL registers, STATUS    1 cycle
completion in queue to ``irq``                  1 cycle
register read, address taken to data valid      1 cycle
register write, both channels taken to effect   1 cycle
==============================================  ===================================

4 Matcher
=========

4.1 Design
----------

The matcher (``ade_dfl_match``) turns the input packet of a compress job
into the beats of section 2.2. It is one pipeline of slots that moves on a
single enable, the step. A slot is a window of 8 bytes, an abort, the empty
block of a zero-length job, or a bubble. The windows of one block always sit
in adjacent stages, so the parse loop sees windows w - 1, w and w + 1 side by
side, as in the record engine's compressor. Bubbles enter only after the last
window of a block or after an abort. The step is low while the output
register is full and not draining, while an alias check holds the parser,
and while a block is open and its next beat has not arrived.

The submodules are listed in the following table, in pipeline order.

=======================  ====================================================
Module                   Contents
=======================  ====================================================
ade_dfl_match_in         job intake, framing check, input byte count, CRC-32,
                         done pulse, 2-entry beat FIFO
ade_dfl_match_hash       window hold register, history ring write, partial
                         products, hash, bank arbiter
ade_dfl_match_table      8 table banks and their valid flops, entry compare,
                         distance, qualification, history view addresses
ade_dfl_match_hist       history ring of four word banks
ade_dfl_match_parse      candidate select, history read, match compare, alias
                         checks
ade_dfl_match_emit       match end, backward extension, sequences, literal
                         masks, output register and skid buffer
=======================  ====================================================

The pipeline stages are listed in the following table. Every stage holds one
slot and moves on the step.

=====  ===================================================================
Stage  Work
=====  ===================================================================
hold   window w is formed from beat w and the first 3 bytes of beat w + 1
s1     partial products of x x 2654435761, eligibility (p + 4 <= e)
s2     hash, bank and index of the 8 positions
s3     bank arbiter, lowest eligible position wins each bank
s4     table read and write of every winner, valid bit read
s5     compare of the stored bytes
s6     distance p - stored position
ps     qualification, history view address of each candidate, candidate
       select and history read
pp     compare of the 24-byte view, match continue or end
ev     match end and next
ex     backward extension, literal run, match start
lit    literal mask of the window (one step after the window, because a
       match in window w + 1 can extend back into window w)
out    output register, then the skid buffer at ``match_blk_*``
=====  ===================================================================

4.2 Input
---------

The control unit's job is taken only while no job is served, and
``deflate_in_tready`` is high only while a job is served and the beat FIFO
has room, or while the rest of a faulty packet is drained. Each beat is
checked against the bytes still expected by the rules of section 4. A good
beat enters the beat FIFO with its block word offset, its job position, its
ring word and the block bytes left from its start (saturated at 16). The
faulty beat enters as an abort slot, and the beats after it up to ``tlast``
are taken at one per cycle and dropped. The correct single beat of a
zero-length job enters as an empty-block slot. The byte count adds the
``tkeep`` bits of every beat of the packet, drained beats included, and
saturates at 2^24 - 1. The CRC takes every good beat one cycle after the
port. ``match_ctl_done`` is pulsed two cycles after the beat with ``tlast``
is taken, with the CRC, the count and OK or FRAMING.

4.3 Hash table
--------------

Each of the 8 banks is an ``ade_ram_1r1w`` of 2^(HASH_LOG-3) entries. A
winner reads its entry and writes its own in the same cycle, and the RAM
returns the old word. The valid bits sit in flops, and the first window of a
job clears all of them in its table cycle, while the writes of that window
set theirs. The table is kept across the blocks of a job.

An entry holds the whole 24-bit job position instead of the position modulo
2^16, with the 4 bytes. The distance is then exact, and a candidate whose
entry is younger than 2^16 bytes qualifies when its bytes are equal and its
distance is at most DIST_MAX. Its 4 source bytes are then the stored ones,
so the history check of section 5.2 holds without a read. An entry 2^16 or
more bytes old is an alias. Its distance modulo 2^16 (1 to DIST_MAX) points
at other bytes, so it is a candidate only once the history has been read.

4.4 History ring
----------------

The ring holds 2^DEF_WINDOW_LOG bytes in four banks of 64-bit words, bank j
holding the words whose index is j modulo 4. A beat is written when it
enters the hold register. The ring word advances by one per good beat and is
never reset between jobs, so a new job does not overwrite bytes that the
previous job's windows still read. The write point leads the window at ps by
at most 10 words, well inside the 256-byte guard below 2^DEF_WINDOW_LOG. The
parser reads 32 bytes per cycle from the four banks and uses the 24 of them
that face window bytes -8 to +15, from 8w - 8 - d.

4.5 Parse
---------

The parse loop is the record engine's: at most one new match per window,
the first allowed candidate, forward extension at 8 bytes per cycle through
the history, and no adder between the history data and the next read
address. A candidate of window w + 1 is allowed once the active match has
failed at or before it, which the view of window w shows one cycle early.
The view mask stops every match at the block end, and the first window of a
block starts with no active match, so no match crosses a block end. The
backward extension limit min(8, p - next, p - d) is formed in the ex stage
from the gap to next and from the stored position, outside the loop. The
limit p - s is implied by p - next, because next is never below s.

Every aliased candidate that can change the choice is checked at ps before
the window steps. The check reads the candidate's view through the parser's
own port, one candidate per cycle, and drops the candidate when the 4 bytes
at distance d differ from its own. A last read restores the view of the
match in pp. A candidate can change the choice when it is allowed and lies
below the lowest allowed candidate that is not an alias. With no match in
pp every position is allowed, so the set is known at once. With a match in
pp the first hold cycle takes the allowed positions from the parser's own
compare before any check read. A window with n aliases to check thus holds
the pipeline for n + 1 cycles, plus one when a match is in pp, and for one
cycle when a match is in pp and no alias needs a check.

Aliases occur only in jobs longer than 2^16 bytes. Each table entry gives
at most one alias per 2^16 bytes of input, because the hit rewrites the
entry, so a job of N bytes has at most N/8 + 2^HASH_LOG aliases and the
checks add at most 3 x (N/8 + 2^HASH_LOG) cycles. The matcher alone
therefore stays well within the compress bound of section 7 on every input.

4.6 Block buffer beats
----------------------

A window beat carries the 8 bytes, their literal mask and the sequence
whose match ended in that window, if any. The block's last window carries
the final sequence with ``blk_end``, ``blk_bytes`` and ``blk_final``. When the
last window also ends a match, the final sequence and the block end follow in
a beat of their own, which holds the pipeline for one cycle. An abort slot
becomes one beat with ``abort`` alone, after the windows of the open block.
The empty block of a zero-length job is one beat with the final sequence
(no literal), ``blk_end``, ``blk_bytes`` zero and ``blk_final``. Sequences
carry the block-relative literal run, the whole match length up to the block
end and the distance.

4.7 Figures
-----------

The cycle figures of the unit are listed in the following table, with the
input offered in every cycle and ``match_blk_ready`` high.

=================================================  ==============================
Figure                                             Value
=================================================  ==============================
Throughput, no alias check                         8 bytes per cycle
Hold for n alias checks                            n + 1 cycles, n + 2 with a
                                                   match in pp
Hold for aliases without a check (match in pp)     1 cycle
Block whose last window ends a match               1 cycle
Between two jobs                                   1 cycle
Beat with ``tlast`` to the job's last beat at      13 to 15 cycles
``match_blk_*``
Beat with ``tlast`` to ``match_ctl_done``          2 cycles
=================================================  ==============================

The worst setup slacks at the slow corner and 480 MHz are listed in the
following table (layout estimate and netlist as written, in ps).

=================================================  ========  =======
Target                                             Estimate  Netlist
=================================================  ========  =======
``make synth BLOCK=dfl UNIT=ade_dfl_match_parse``  +4.5      +62.0
``make synth BLOCK=dfl UNIT=ade_dfl_match``        +6.5      -543.5
=================================================  ========  =======

The unit's worst estimated path runs from the parse's continuation ring to
the read enable of a history bank. Its worst netlist path is the read of the
table valid flops, whose index fans out to 2^(HASH_LOG-3) selects per bank
before buffering. Synthesis trades spare time for area, so a small
estimated slack does not mark a long path. By the guess in the synthesis
log, a build of the unit for speed would leave about 870 ps.

5 Block Buffer
==============

5.1 Design
----------

The block buffer (``ade_dfl_blk``) holds two block buffers that the matcher
fills in turn. Each buffer has a byte store of BLOCK_WORDS words of 64 bits
and a sequence store of SEQ_DEPTH entries of ``seq_t``, both
``ade_ram_1r1w``. A window is written at the next word offset of its block
and a sequence at the next sequence address, one cycle after the beat is
taken. The encoder reads both stores with one-cycle read latency.

While a block fills, its symbols are counted in flops, one set of 286
literal/length and 30 distance counters of CNT_W bits per buffer. Symbol 256
has no counter and always reads one. The counts of the buffer named by
``tree_blk_count_buf`` are shown through a 2:1 mux after the counter flops,
with no latency, so the tree builder should drive the select from a flop.
The count pipeline (``ade_dfl_blk_count``) follows the intake register with
four stages, so a beat with eight literals and one match is counted in every
cycle and the matcher never waits for the counts. The stages are listed in
the following table.

=====  ==================================================================
Stage  Work
=====  ==================================================================
1      intake register, store writes
2      match length less three, distance symbol
3      pieces of 258 by a multiply with a rounded-up reciprocal
4      last piece and its symbol, literal increments (0 to 8 per symbol)
5      counter update, descriptor into the descriptor queue
=====  ==================================================================

The number of 258-byte pieces of a match of length M is
floor((M - 3) / 258), formed as ((M - 3) x 16257) >> 22. The rest then lies
from 3 to 260. A rest up to 258 is the last piece. A rest of 259 or 260 is
sent as a piece of rest - 3 (symbol 284) and a piece of 3 (symbol 257), as
the split rule of the specification gives. Each piece counts its length
symbol and the match's distance symbol. An elaboration check proves the
reciprocal exact for every length up to BLOCK_BYTES, so a build with a
larger block fails at elaboration rather than counting wrongly.

5.2 Buffers and descriptors
---------------------------

A beat with ``blk_end`` closes the buffer being filled, marks it busy and
moves filling to the other buffer. The descriptor leaves the count pipeline
with the block's last count update, so the counts are complete when the
descriptor is offered. A buffer stays busy until the encoder releases it,
and the release clears its counters in the next cycle. ``match_blk_ready`` is low only
while the buffer to be filled next is busy, or while four descriptors are in
the count pipeline and the queue. The second condition needs four aborts in
flight and does not bind in normal operation.

An abort drops the partial block and holds no buffer. Its descriptor has
``abort`` set, zero bytes and sequences, and names the buffer that was being
filled, which the next job fills again. The partial block's counters are
cleared in the cycle the abort leaves the count pipeline, in order with the
next job's updates. The encoder neither reads nor releases a buffer for an
abort descriptor, and the tree builder must not use its counts.

5.3 Figures
-----------

The unit's figures are listed in the following table.

==========================================  =====================================
Figure                                      Value
==========================================  =====================================
matcher beats taken                         1 per cycle, windows of 8 bytes
descriptor offered after the end beat       5 cycles
store read latency                          1 cycle
buffer free after ``enc_blk_release``       1 cycle, counters cleared in the same
                                            cycle
count view                                  2:1 mux after the counter flops, no
                                            latency
symbol counters                             2 x 316 x CNT_W flops
byte stores                                 2 x BLOCK_WORDS x 64 bits
sequence stores                             2 x SEQ_DEPTH x SEQ_W bits
==========================================  =====================================

6 Tree Builder
==============

6.1 Operation
-------------

The tree builder (``ade_dfl_tree``) takes one block descriptor at a time. It
names the descriptor's buffer on ``tree_blk_count_buf``, waits two cycles for
the counts to settle, and then reads the literal/length and distance counts,
one symbol of each per cycle. Three code builders of one module
(``ade_dfl_tree_build``) make the codes: one for the literal/length alphabet
(286 symbols, limit 15), one for the distance alphabet (30 symbols, limit 15)
and one for the code-length alphabet (19 symbols, limit 7). The first two run
at the same time. When both are done, one walk over the 316 symbols writes
the LITLEN and DIST tables and feeds the run-length coder
(``ade_dfl_tree_rle``). The code-length stage (``ade_dfl_tree_clen``) then
runs its builder on the run-length counts and forms HCLEN and the header
size, the three block sizes are formed, and the block type is chosen. A
fixed block then rewrites LITLEN and DIST with the fixed codes, a dynamic
block writes its HEADER table, and a stored block writes nothing more.
Finally the encoder descriptor is offered.

The unit is split into the modules listed in the following table. The top
level holds only their instances.

=====================  ==========================================================
Module                 Contents
=====================  ==========================================================
ade_dfl_tree_seq       block steps, descriptor, table sets, bit position, block
                       sizes and type, encoder descriptor
ade_dfl_tree_scan      count reads, scan and fixed size
ade_dfl_tree_build     code builder of one alphabet (three instances)
ade_dfl_tree_walk      walk over both alphabets, dynamic data size, HLIT and HDIST
ade_dfl_tree_rle       run-length coder
ade_dfl_tree_clen      code-length code, HCLEN and header size
ade_dfl_tree_write     HEADER entries and the table write port
=====================  ==========================================================

The steps of one block are listed in the following table, with their cycle
counts in the worst case (every one of the 316 symbols used).

================  ===============  ===================================================
Step              Cycles           Work
================  ===============  ===================================================
take and settle   3                descriptor taken, buffer named, counts settle
scan              286 + 3          counts read, leaves sorted, fixed size summed
merge             285              two-queue merge, one node per cycle
depth pass        up to 52         leaf counts per depth, eight nodes per cycle
length limit      up to 102        one step per cycle, the steps at LIMIT - 1 and
                                   those that follow a step at LIMIT - 2 together
                                   (section 6.3)
codes             8                first code and rank bound, two lengths per cycle
walk              316 + 6          LITLEN and DIST entries, run-length coding,
                                   dynamic data size
code-length code  up to 86         scan, merge, depth pass, limit, codes and walk of
                                   the 19 symbols
sizes and choice  2                three sizes, block type
table writes      up to 343        HEADER (dynamic: 1 + HCLEN entries, then a
                                   second walk of 316 + 6 cycles) or LITLEN and
                                   DIST (fixed, 316)
================  ===============  ===================================================

6.2 Code builder
----------------

A builder sorts the used symbols by insertion into a shift array as their
counts arrive in symbol order. A new leaf goes after every leaf whose count
is not above its own, so equal counts stay in symbol order. The merge takes
the two lighter heads of the leaf array and of a node queue each cycle, the
leaf on a tie, and appends their sum to the node queue. The three possible
sums are formed beside the compares. A consumed leaf records its rank along
the sorted list, and each new node pushes its number of internal children
(0 to 2) onto a stack.

Parent links run in creation order, so the stack read from the root down is
the breadth-first order of the tree, and the internal nodes of one depth are
consecutive. The depth pass takes up to eight nodes per cycle from the
stack, never across a depth, and counts the leaves of depth d + 1 as twice
the internal nodes of depth d less the internal nodes of depth d + 1. Its
cycles are the internal nodes of each depth divided by eight and rounded up,
summed over the depths. A tree has at most 285 internal nodes, and they lie
on at most 19 depths at 16 KiB and 16 at 4 KiB (section 6.3), so the pass
takes at most 52 and 49 cycles. Leaves deeper than the limit count at the
limit. The overflow counts every node deeper than the limit, twice the
internal nodes of each depth from LIMIT on.

The length limit of the specification then runs one step per cycle. While
the deepest length below the limit is LIMIT - 1, every step uses that same
length, so those steps are taken in one cycle. A step at LIMIT - 2 leaves two
leaves at LIMIT - 1, and the up to two steps that follow there are taken in
the same cycle. The result is the same as one step at a time. Section 6.3
bounds the number of cycles.

From the length counts the builder forms the first canonical code of each
length and, for each length k, the number of ranks that get a length of k or
more, two lengths per cycle. The counts of each cycle are read into
registers in the cycle before, so the adds start from flops. The length of a
symbol then follows from its rank by comparison with those bounds, so no
pass over the sorted list is needed. When fewer than two symbols of an
alphabet are used, a one-cycle step gives the two symbols that the
specification names the ranks 0 and 1 and two lengths of 1.

The walk presents every symbol of an alphabet in ascending order. Three
cycles later the builder returns its length and its code, bit-reversed for
LSB-first packing, and advances the next code of that length.

6.3 Length-limit bound
----------------------

The cycles of the length limit follow from the count total of an alphabet.
The depth of the tree is bounded first. In a Huffman tree no node is lighter
than a deeper one, so the sibling of each ancestor of a node weighs at least
as much as the ancestor's child on the path. The weights along the path then
grow at least as fast as the Fibonacci numbers (F(1) = F(2) = 1), and a node
of weight w at depth d needs a count total of at least F(d + 1) w + F(d). A
leaf at depth D thus needs a total of F(D + 2) or more. The count totals of
one block and the depths they allow are given in the following table.

==============  ====================================  =========  =========
Alphabet        Count total at most                   Depth,     Depth,
                                                      16 KiB     4 KiB
==============  ====================================  =========  =========
literal/length  block bytes + 1 (end of block)        19         16
distance        match pieces: one match per window    15         12
                of 8 bytes, and each further piece
                covers 258 bytes (2,112 and 528)
code-length     HLIT + HDIST = 316                    11         11
==============  ====================================  =========  =========

The distance alphabet therefore never passes its limit in the engine. Its
builder also ends long before the literal/length builder, which it runs
beside.

The cycles are then bounded by the overflow (the nodes deeper than LIMIT).
The specification takes overflow / 2 steps. After the first cycle, no cycle
works at LIMIT - 1 alone, because a cycle at LIMIT - 2 consumes the two
leaves it makes there. A step at LIMIT - 3 or above is followed by steps at
the next length for both leaves it makes, so those steps form binary trees
whose ends are steps at LIMIT - 2, each of which takes three steps of the
specification in one cycle. Only the last such tree can be cut short, by at
most one branch per length. This gives at most overflow / 4 + (LIMIT + 3) / 2
cycles, the last cycle included, which is 9 above overflow / 4 for the
limit 15 and 5 for the limit 7. Note that the cycles depend only on the
depth profile of the tree (the leaves at each depth), because the length
counts and the overflow do, whatever the symbol order.

The overflow is bounded as follows. Each node at depth LIMIT + 1 heads a
subtree of l leaves and 2l - 1 nodes, and weighs at least l. At 16 KiB such a
node weighs at most 9 by the Fibonacci bound, so the overflow is at most 17m
for m such nodes. At least 16 - log2(m) leaves lie above them, one beside each
ancestor that does not branch on the path with the fewest branches, so the
subtrees hold at most 270 + log2(m) of the 286 symbols and the overflow is at
most 540 + 2 log2(m) - m. Together these give an overflow of at most 518. For
the 4 KiB case a search over the heads and their ancestors keeps, for each
overflow, the least weight, larger child weight and leaf count that a node at
each depth can have, and drops states whose Fibonacci bound passes the count
total. For the code-length alphabet every depth profile of 2 to 19 leaves
(13,675 of them) is enumerated whose weights, taken as small as the Huffman
order allows, stay within 316, and the limit is run on each.

The literal/length cycles are bounded by a second search, which builds every
depth profile of at most 286 leaves from its deepest depth up and keeps, for
each depth d, floors on the count total of the nodes at d (T(d)) and on the
weight of the heaviest of them (H(d)). With n(d) nodes and L(d) leaves at d,
the floors follow from the Huffman order. A leaf at d weighs at least H(d + 1),
and so does every other node at d, so T(d) is at least
T(d + 1) + L(d) H(d + 1) and at least n(d) H(d + 1). H(d) is at least
H(d + 1) + H(d + 2), the mean T(d) / n(d), and the mean of the internal nodes,
2 T(d + 1) / n(d + 1). A partial profile is dropped in the following cases:

* the path bound F(d + 1) H(d) + F(d) H(d + 1) passes the count total

* T(d), plus the fewest leaves above d that complete the tree (the binary
  digits of 2^d - n(d)), each at least the Fibonacci floor of the heaviest
  node one depth down, passes the count total, or those leaves pass 286

* another partial profile with the same nodes, floors and overflow left uses
  no more symbols and no more count total and has no fewer limit cycles

* even at one limit cycle per two units of overflow it cannot reach the
  cycles asked for

The cycles are counted exactly along the way. The limit step never takes a
leaf at d while a leaf between d and LIMIT is left, so the cycles spent at d
follow from L(d) and the overflow left by the deeper depths. The deepest depth runs from 16 to 19,
where the Fibonacci bound ends. The floors hold for every count set, so the
search may keep profiles that no count set reaches, which only loosens the
bound. The results are listed in the following table.

======================  ========  =======  ===========  ================================
Alphabet, block         Overflow  Cycles   Most cycles  Shown by
                        at most   at most  reached
======================  ========  =======  ===========  ================================
code-length             22        6        6            every depth profile
literal/length, 4 KiB   24        6        4            overflow and cycle searches,
                                                        testbench block
literal/length, 16 KiB  518       102      78           overflow argument, cycle search,
                                                        testbench block
======================  ========  =======  ===========  ================================

The searches (``make -C dv/dfl/unit/tree limit-bound``) take about 20
seconds. The worst code-length profile is reached by the counts 1 (13
symbols), 9, 14, 23, 37, 60 and 97 (total 253). At 16 KiB the cycle search
finds profiles with 102 cycles and none with 103. One of them has 1, 1, 1,
1, 1, 1, 1, 0, 2, 0, 3, 1, 0, 1, 0, 9 and 262 leaves at depths 1 to 17. The
bound of 102 cycles is 44 below the 146 that the other steps leave (section
6.6). The least count total that gives such a profile was not computed, so
the bound may not be reached. The unit testbench
(``make -C dv/dfl/unit/tree test``) builds its ``limit_litlen`` block at
each build's block size from counts of 1 under a chain of counts, each the
least that keeps the chain, and takes the flat and chain sizes with the most
limit cycles. At 16 KiB this is 217 flat symbols under a chain of 9 (count
total 16,375, overflow 306, 78 cycles), and at 4 KiB 19 under 11 (3,947,
overflow 6, 4 cycles). Its codes match the model, and the block takes 1,377
cycles at 16 KiB.

6.4 Run-length coding
---------------------

The run-length coder takes the lengths of the first HLIT literal/length
symbols and the first HDIST distance symbols during the walk, as one
sequence. It codes each run as it grows: a run of zeros sends symbol 18 each
time it reaches 138, and a run of repeats sends symbol 16 each time it
reaches six. The rest goes out when the run ends. This gives the symbols of
the specification's rule in the same order, up to three in one cycle. They
pass a queue of eight entries and leave it at one per cycle, and are counted
there. Every symbol covers at least one length, so the queue never holds
more than a few.

The symbols are not stored. For a dynamic block a second walk over the 316
symbols feeds the lengths to the coder again, and each symbol that leaves
the queue is written as its HEADER entry. The second walk writes no LITLEN or
DIST entry.

6.5 Tables and descriptor
-------------------------

The table write port is registered and carries one entry per cycle. The
walk writes every LITLEN and DIST entry with the dynamic code, before the
block type is known. A symbol without a length gets code 0 and length 0. The
HEADER table holds, in order, the 14-bit entry HLIT - 257 | (HDIST - 1) << 5 |
(HCLEN - 4) << 10, HCLEN entries of 3 bits in the RFC 1951 order, and one
entry per run-length symbol with its code in the low bits and its extra bits
above. The descriptor's ``hdr_count`` is 1 + HCLEN + the run-length symbols
for a dynamic block, and zero otherwise.

The sizes are formed as the specification states. The extra bits count the
same in fixed and dynamic coding and are summed once during the scan, with
the fixed size. The dynamic data size is summed during the walk, and the
header size from the code-length walk. The stream bit position modulo 8 at
the block start is a register that is cleared at reset and after a final or
abort descriptor, and advances by the chosen size otherwise.

The decisions that the specification leaves to the unit are these.

- Every descriptor, abort and stored ones included, names the next set. The
  set is busy from the transfer of its descriptor to the encoder's free
  pulse for it. The walk waits until the set is free, and so does the offer
  of an abort descriptor.
- A stored block leaves the dynamic entries of the walk in its set. A fixed
  block writes the fixed codes over them.
- The descriptor is offered only after the last table write has left the
  port, so no entry is written in a cycle in which the descriptor is valid.
- An abort descriptor carries BTYPE 0 and ``hdr_count`` zero, and its
  other fields are those of the block descriptor.

6.6 Latency and throughput
--------------------------

The builder must finish a block within 1,536 cycles of taking its
descriptor. The derived worst case of each build is listed in the following
table, from the step counts of section 6.1 and the length-limit bound of
section 6.3.

=====================================  ==========  =========
Figure                                 16 KiB      4 KiB
=====================================  ==========  =========
steps without the length limit         1,390       1,387
length limit, bound of section 6.3     102         6
worst case                             1,492       1,393
margin to the 1,536-cycle budget       44          143
=====================================  ==========  =========

Without the length limit the two builds differ only in the depth pass (52
and 49 cycles). The budget assertion checks every block in simulation. The
unit testbench (``make -C dv/dfl/unit/tree test``) measures its worst block
at 1,377 cycles (``limit_litlen``) and the mean at 1,089 at 16 KiB, and
1,345 and 1,072 at 4 KiB. A fixed or stored block whose counts hold few
symbols still scans and walks every symbol, about 1,000 cycles. A wait for a
busy table set adds to these figures. One block is in the unit at a time,
and the next descriptor is taken in the cycle after the encoder takes the
offer.

Most of the registers are in the literal/length builder's shift arrays
(leaves, nodes, stack and ranks, about 12,900 bits).

6.7 Checks
----------

The checker modules bound into the unit check the handshakes, that tables
are written and descriptors offered only for a free set, that sets are named
in turn, that abort descriptors write nothing, the entry addresses and
lengths, the 1,536-cycle budget (not counting cycles in which the named set
is busy), that every code is complete after the length limit, that the node
queue and the run-length queue never overflow, and the walk alignment.

7 Encoder
=========

7.1 Design
----------

The encoder (``ade_dfl_enc``) turns each descriptor from the tree builder
into a stream of ops, one per cycle, and each op into a chunk of up to 128
bits that a bit accumulator packs into 64-bit beats on ``deflate_out``. The
unit is split into an op generator (``ade_dfl_enc_gen``), a symbol pipeline
with the code tables (``ade_dfl_enc_sym``) and the packer
(``ade_dfl_enc_pack``), joined by three queues. The ops and chunks are
defined in ``ade_dfl_enc_pkg``.

The op generator takes a descriptor only when it has issued every op of the
previous block, so the tail of one block and the head of the next overlap in
the pipeline. For each block it issues BFINAL and BTYPE (3 bits), then:

- stored: LEN and NLEN after padding to a byte, then one op per word of the
  byte store with up to 8 bytes;
- fixed: the sequences, then end of block;
- dynamic: one op per HEADER entry, the sequences, then end of block.

After the final block an op pads to a byte and ends the packet. An abort
descriptor issues one op that drops the partial byte in the accumulator,
sends the whole bytes held and then the error beat (``tkeep`` zero, ``tlast``
and ``tuser`` high). No BFINAL block is sent for an aborted job.

7.2 Sequences
-------------

Sequences are read ahead from the sequence store into an 8-entry queue under
credits, two register stages after the read. The second stage adds the
literal run and the match length, so the running block offset of each
sequence is a single add in its own loop. A sequence leaves as one op per
group of four literals, the last group carrying the first match piece, and
then one op per further piece. Pieces follow the split rule of the
specification, so a piece is 258 bytes while more than 260 remain, and a rest
r of 259 or 260 leaves as r - 3 and 3.

Literal bytes are read from the byte store at the running offset. A group of
at most four literals lies in at most two words, and only a word not yet read
is read again, so an op needs zero, one or two new words. Each op sees a
16-byte window of the last word read and the words popped with it. The store
gives one word per cycle, so the word addresses wait in two queues that take
alternate entries and drain at one read per cycle from a flop. The read data
goes into two word queues that also take alternate entries, so an op can pop
two words at once. Ten word credits bound the four queues. A sequence with
at most four literals takes one cycle as long as the reads keep up on
average, and an op waits for its words only where most ops need two.

7.3 Symbol pipeline and tables
------------------------------

Each table set holds LITLEN (286 entries), DIST (30) and HEADER (336) entries
of a 16-bit code and a 5-bit length in flops, written through
``tree_enc_wr_*`` at any address in range. Writes out of range are ignored.
A code is masked to its length when it is read, so bits above the length
need not be zero. The symbol pipeline has six stages, listed in the following
table.

=====  ===================================================================
Stage  Work
=====  ===================================================================
1      op and literal bytes from the window, stored word
2      length symbol and extra bits, distance symbol and extra bits,
       HEADER entry read
3      LITLEN reads for four literals and the length or end-of-block
       symbol, DIST read, set free pulse
4      literal pairs, length code with extra bits, distance code with
       extra bits
5      four literals, length and distance parts
6      chunk of up to 108 bits (a stored word is 64 bits)
=====  ===================================================================

``enc_tree_set_free`` pulses when the last op of a block that reads the set
passes stage 3: end of block for a Huffman block, the op after the last word
for a stored block, and the abort op for an abort. ``enc_blk_release``
pulses one cycle after the generator has issued the block's last op, when
every read of the block has been issued. An abort descriptor holds no block
buffer, so it reads and releases none.

7.4 Bit accumulator
-------------------

The packer holds up to 256 bits. It takes a chunk while it holds at most 128
bits, pads to a byte first when the chunk asks for it, and sends a full beat
while it holds more than 64 bits. The last bits of a packet therefore stay in
the accumulator until the final pad, and every beat of a packet is full
except the last one, or the one before the error beat. Beats leave through a
two-entry queue, so the port is driven from flops at one beat per cycle.
``enc_ctl_done`` pulses two cycles after the last beat of a packet is taken,
with the packet's byte count (the error beat counts zero bytes). The bytes of
each beat are added a cycle after it leaves, so the count's adder starts from
flops.

7.5 Figures
-----------

The cycle figures of the following table follow from one op per cycle with
the output always ready. A block of S sequences costs the ops of its
sequences, plus one op for BFINAL and BTYPE, one per HEADER entry, one for
end of block and one that closes the block.

==========================================  =====================================
Figure                                      Value
==========================================  =====================================
ops                                         1 per cycle
sequence with 0 to 4 literals               1 op
further literals of a sequence              1 op per 4
match longer than 258 bytes                 1 op per further piece
HEADER                                      1 op per entry
stored block of B bytes                     3 + ceil(B / 8) ops, 2,051 for
                                            16 KiB, and the closing op waits
                                            for the last word read
descriptor taken to its first op            1 cycle
closing op of the final block to ``tlast``  11 cycles, plus one per full beat
on the port                                 still held
``tlast`` taken to ``enc_ctl_done``         2 cycles
table flops                                 2 x 652 x 21
==========================================  =====================================

8 Decoder
=========

8.1 Design
----------

The decoder (``ade_dfl_dec``) takes one decompress job at a time from the
control unit, reads the job's packet on ``inflate_in``, decodes the raw
DEFLATE stream and sends its tokens to the copy engine. It is built from the
submodules of the following table.

==================  ============================================================
Module              Work
==================  ============================================================
ade_dfl_dec         connections of the submodules below
ade_dfl_dec_seq     job intake, block and dynamic header fields, stored-block
                    copy, decode control and status, done
ade_dfl_dec_lens    code-length code, builder loads, run-length coded lengths
ade_dfl_dec_tok     length and distance values, token register, eight-entry
                    token queue (``ade_fifo``), stop sampling
ade_dfl_dec_in      input register, framing classes of each beat, input byte
                    count, usable byte register
ade_dfl_dec_loop    128-bit bit window, decode tables in flops, secondary
                    index, symbol loop, loop results
ade_dfl_dec_build   code lengths and counts, canonical codes, code checks,
                    table fill (one instance per alphabet)
ade_dfl_dec_pkg     table entry, loop states, extra-bit and base tables
==================  ============================================================

The sequencer (``ade_dfl_dec_seq``) holds the decode state and tells the
other stages which phase it is in. The code-length stage
(``ade_dfl_dec_lens``) turns the code-length symbols of the loop into writes
of both builders and reports each run back to the sequencer, which checks it
and restarts the loop.

A job starts with a START token that carries ``job_out_max``. The decoder then
parses block headers, sends stored bytes as LIT tokens of up to eight bytes,
and decodes Huffman blocks in the symbol loop, which sends one LIT token of
one byte per literal and one MATCH token per length and distance pair. The
job ends with an END token that carries the decoder's status, after which
the rest of the packet is taken up to ``tlast`` and dropped. A job with
``job_in_len`` zero sends START and END with LENGTH and drains its packet.

8.2 Input and bit window
------------------------

Every beat is first held in an input register, so no path runs from the
stream ports to the framing logic. The beat is then classed against the
bytes still expected, by the rules of the interface specification. The
``tkeep`` bits of every beat of the packet are summed, saturating at
2^24 - 1, and reported with ``dec_ctl_done``. A usable beat moves its bytes,
masked by ``tkeep``, into a byte register. When a beat ends the usable input
(the last beat, a faulty beat, or an early or late end), no further byte
enters the window, and the fault flag selects FRAMING over TRUNCATED for a
later symbol that runs past the end. A faulty beat whose bytes are not used
never reaches the byte register.

The bit window holds 128 bits and is consumed from bit 0. The byte register
joins the window whole, above the held bits, in any cycle in which the window
holds at most 64 bits, so the window is refilled at 64 bits per cycle. The
window never holds bits past ``job_in_len``, and bits above the held count
read zero. Header fields and stored bytes are consumed by the decode control,
and symbols by the loop, never both in one cycle. A beat never joins the
window in a cycle in which the decode control may consume, which it knows
from registers alone, so the join and the header shift are never in series.
The loop's table total steers only the last five stages of the shift that
follows the join.

8.3 Block headers
-----------------

The decode control reads BFINAL and BTYPE once three bits are held. BTYPE 3
ends the job with BLOCK_TYPE. A stored block skips the bits up to the next
byte boundary, reads LEN and NLEN and checks them (STORED), and then sends
its bytes. The bytes already in the window leave it first, at most eight and
at most the bytes still due per cycle. Once the window is empty, each beat of
the byte register is sent whole as one LIT token without entering the window,
so a stored block runs at eight bytes per cycle. A beat that holds more bytes
than the block still needs joins the window instead. A stored block of LEN
zero sends no token.

A fixed block loads the fixed code lengths into both builders. The tables
built from them are kept, and later fixed blocks of any job use them without
a build until a dynamic header overwrites the literal/length table. A
dynamic block reads HLIT, HDIST and HCLEN (HEADER for HLIT above 286 or HDIST
above 30), then the 3 x HCLEN bits of the code-length code in one cycle. The
code-length code is built into the literal/length primary table, and its
symbols are read through the same loop, one per cycle. A length symbol (0 to
15) writes one length. A repeat symbol (16, 17, 18) stops the loop for two
cycles, in which its run is formed, checked and written, and the loop
restarts. Runs cross from the literal/length lengths into the distance
lengths. The header checks are made in stream order, each once the bits it
needs have been read, as listed in the following table.

========================================  =====================================
Check                                     Made
========================================  =====================================
HLIT above 286, HDIST above 30            after the 14 bits of HLIT, HDIST and
                                          HCLEN
code-length code over-subscribed or       after the 3 x HCLEN bits, before any
incomplete (also with no lengths at all)  run-length symbol
symbol 16 as the first length             after the symbol and its two extra
                                          bits
run past HLIT + HDIST                     after the symbol and its extra bits
no end-of-block length, a code over-      after the last length, before the
subscribed, or incomplete beyond the      table fill
accepted cases
========================================  =====================================

A literal/length code with one code of length 1 and a distance code with
one code of length 1 or with no lengths are accepted. Every other
incomplete code ends with HEADER.

8.4 Tables and builders
-----------------------

The decode tables are flops in ``ade_dfl_dec_loop``. The literal/length
primary table has 512 entries indexed by window bits [8:0], and the distance
primary table 256 entries indexed by bits [7:0]. An entry holds the entry
class, the symbol, the code length and the total of code and extra bits. The
base and the extra-bit count of a length or distance follow from the symbol
through constant tables in the token stage, which keeps the entries narrow
and leaves the loop with the total alone. The classes are literal (also a
code length of 0 to 15, and every valid distance symbol), length (also a
repeat symbol), end of block, secondary and error.
An error entry covers bit patterns that match no code and the symbols 286,
287, 30 and 31, and its total is the bits that must be present before the
error stands: the code length for a symbol, and one bit for an unmatched
pattern.

Codes longer than the primary index live in secondary tables of 286
(literal/length) and 30 (distance) entries, in canonical order. For each
length above the primary index the builder keeps the limit (first code plus
count) and the offset of that length's first secondary entry. The loop
reverses the window bits of every candidate length, takes the shortest
length whose code value lies below its limit, and adds the offset. It forms
this index from the window in every cycle, in parallel with the primary
read, and registers it when the primary entry says secondary.

Each builder (``ade_dfl_dec_build``) holds its alphabet's code lengths in a
shift register (288 and 32 entries) and counts each length as it is written.
It then runs through the 15 lengths, one per cycle, for the first codes,
limits, offsets and the Kraft balance, which gives the over-subscribed,
incomplete, single-code and empty flags. The fill clears the primary table in
one cycle and hands out canonical codes to two symbols per cycle. A code of at
most the primary index writes every primary entry whose low bits equal the
reversed code, and a longer code writes its secondary entry and marks its
primary prefix as secondary. Both builders run at the same time.

8.5 Symbol loop
---------------

The loop (``ade_dfl_dec_loop``) decodes one symbol per cycle while the window
holds at least 32 bits, or fewer once the usable input has ended. The entry
read from the table of the current state steers the window shift and the
next state, and nothing else is in the cycle, so the loop needs no adder. The
decode of a symbol costs the cycles of the following table.

=====================================  ==========================
Symbol                                 Loop cycles
=====================================  ==========================
literal or end of block                1
length and its distance                2
code longer than the primary index     1 more (per code)
code-length symbol 0 to 15             1
code-length symbol 16, 17 or 18        3
=====================================  ==========================

The loop registers each result with the 28 window bits from which the extra
bits are taken. The token stage adds the extra bits to the length or
distance base one cycle later, outside the loop. Length symbol 284 with
extra value 31 gives 258. When the usable input has ended and the entry's
total is above the held bits, the loop reports a short symbol, so only the
symbol's own bits count, not the bits that the table index reads. The decode
control ends the job on that result and halts the loop in the next cycle,
and the loop's results of that cycle are dropped. An error entry and end of
block stop the loop by themselves.

8.6 Tokens, errors and done
---------------------------

Tokens pass a token register into an eight-entry queue towards the copy
engine. The loop runs only while the queue holds at most five tokens,
which leaves room for the result, the token register and the symbol of the
current cycle. The status codes come in stream order: TRUNCATED or FRAMING
for a short field or symbol, BLOCK_TYPE, STORED, HEADER and SYMBOL from the
decode. After the final block the decoder reports TRAILING when a whole byte
is held in the window or the byte register, and otherwise waits for the end
of the usable input and reports FRAMING after a faulty beat or OK. The
decoder never reports DISTANCE or OVERRUN.

``copy_dec_stop`` is registered, and ends decoding in any header, stored or
loop state one cycle after it rises. The decoder then sends END with the
status reached so far, which the copy engine does not use. A stop is not
sampled while an END token is in the token register or queue. The copy engine
holds the stop low once the failing job's END has been taken from the
decoder, so a sampled stop always belongs to the job being decoded.
``dec_ctl_done`` is pulsed once END
is in the token register or queue, the packet has been taken up to
``tlast`` and any table fill cut short by a stop has ended. The next job is
taken in the cycle after.

8.7 Choices
-----------

The specification leaves the points of the following table to the decoder.

==========================================  ===================================
Point                                       Choice
==========================================  ===================================
bits that match no code (single code of     one bit must be present, else the
length 1, empty distance code)              symbol is short
symbol 286, 287, 30 or 31                   its code bits must be present, its
                                            extra bits are not read
symbol 16 as the first length, run past     checked once the symbol and its
HLIT + HDIST                                extra bits are present
code-length code with no lengths            incomplete, so HEADER
status of END after a stop                  the status reached so far (OK
                                            unless an error came first)
Huffman literals                            one LIT token of one byte each
stored bytes                                LIT tokens of 1 to 8 bytes, split
                                            where the window or a beat ends
fixed tables                                kept across blocks and jobs until
                                            a dynamic header overwrites them
==========================================  ===================================

8.8 Figures
-----------

The decoder's cycle figures by construction are listed in the following
table. They count decoder cycles with the input offered in every cycle and
the copy engine taking a token in every cycle.

==========================================  ===================================
Step                                        Cycles
==========================================  ===================================
job start to START token                    2
block header (BFINAL, BTYPE)                1
stored header, then per stored word         1, then 1 per 8 bytes
fixed block, first in the tables            about 165 (build), else 0
dynamic header, HLIT 286 and HDIST 30,      at most 511, from the block header
one run-length symbol per length            to the first symbol
final block end to END token                1 to 2, after the trailing check
input beat to window                        2 (input and byte registers)
==========================================  ===================================

The symbol loop synthesized alone (``make synth BLOCK=dfl
UNIT=ade_dfl_dec_loop``) meets 480 MHz at the slow corner with the 9-bit
literal/length and 8-bit distance primary tables, so neither table was
shrunk and the loop keeps one cycle per step.

The loop takes about 1.4 cycles per symbol on text compressed by zlib at
level 6, where about 60 % of the symbols are literals and a match averages
about 8 bytes. Every decoder cycle consumes window bits, sends a token or
belongs to a header whose cycles are bounded by its own bits, so no stream
stops the decoder.

8.9 Cycle bound
---------------

The decompress bound of the interface datasheet (section 7) is shown in
parts. Each stage of the decoder has its own bound on the cycles it may spend
per unit of work, proved by k-induction on the stage alone. The ports of its
neighbours are free except for the rules that those neighbours keep, which the
proof assumes. Each bound and each assumed rule is also a concurrent assertion
of a checker (``ade_dfl_dec_loop_chk``, ``ade_dfl_dec_build_chk`` and
``ade_dfl_dec_seq_chk``), so every simulation checks them. The stage bounds
are listed in the following table.

=============  =========================  ======================================
Stage          Proof                      Bound
=============  =========================  ======================================
symbol loop    ``formal/dfl_dec_loop``    With token credit and a symbol held (32
                                          bits, or the rest of the input), the
                                          loop steps in every cycle. A step
                                          consumes at least one bit, except a step
                                          into a secondary table, whose next step
                                          consumes. While it waits for bits, the
                                          loop takes every beat offered.
header fields  ``formal/dfl_dec_hdr``     BFINAL and BTYPE (3 bits), LEN and NLEN
                                          (32 bits after the padding), HLIT, HDIST
                                          and HCLEN (14 bits) and the code-length
                                          code (3 x HCLEN bits) are each taken in
                                          the first cycle in which the window
                                          holds them, and the window takes beats
                                          until then. START and END wait only for
                                          token credit. A fixed block header and
                                          the start of the codes pass take one
                                          cycle each.
code lengths   ``formal/dfl_dec_hdr``     A repeat symbol holds the loop for two
                                          cycles after its step, and the loop then
                                          restarts or the header ends.
table build    ``formal/dfl_dec_build``   The codes pass ends 16 cycles after its
                                          start, and a fill of n symbols within
                                          ceil(n/2) + 2 cycles. The code-length
                                          code is built within 29 cycles of its
                                          bits, and the tables within 164 cycles
                                          of the last length or of a fixed block
                                          header. A fill left running by a stop
                                          holds the drain for at most 147 cycles.
stored copy    ``formal/dfl_dec_stored``  Every cycle sends 1 to 8 stored bytes,
                                          from the window or as a whole beat, or
                                          waits for token credit, or lets a beat
                                          join a window that holds less than a
                                          byte. The block ends with its last byte.
=============  =========================  ======================================

The rules assumed of the neighbours are these. The decode control consumes
only held bits, only while the loop is idle, and starts the loop only when it
is idle. A beat holds 1 to 8 bytes, and none follows the end of the usable
input. The builders start a fill only after the codes pass and never load or
write lengths during a fill, and the control proofs take the builder timing
that ``formal/dfl_dec_build`` proves. Because the decode tables have no reset,
the loop proof assumes that the entry read by a step keeps the rules of the
written entries (a secondary entry is never SUB, and every other entry
consumes at least one bit). The builder proof shows that every written entry
keeps them, and ``a_step_sec_entry`` and ``a_step_entry_bits`` check the
entries read in simulation.

The proofs are listed in the following table, with their depth and their run
time on one core (``formal/run.sh`` with ``FORMAL_JOBS=1``). The cover tasks
show, among others, a code-length build that takes its bound of 29 cycles
and a step out of a secondary table.

============================  =====  =====  =======
Task                          Mode   Depth  Time, s
============================  =====  =====  =======
dfl_dec_loop/loop:prove       prove  2           32
dfl_dec_loop/loop:cover       cover  4          200
dfl_dec_hdr/hdr:prove         prove  2            2
dfl_dec_hdr/hdr:cover         cover  35         145
dfl_dec_build/build:litlen    prove  2            8
dfl_dec_build/build:dist      prove  2            1
dfl_dec_build/build:control   prove  2            2
dfl_dec_stored/stored:prove   prove  2            2
============================  =====  =====  =======

With the input offered in every cycle and the output ready, every decoder
cycle of a job falls in one of the classes of the following table, which
gives the term of the datasheet bound that pays for it. The latency of the
input stage (section 8.8) and the figures of the copy engine (section 9.5)
hold by construction and are not proved.

====================  =================================  ======================
Cycles                At most                            Term
====================  =================================  ======================
consumed bits         one per input bit (header field,   128 x ``job_in_len``
                      loop step, stored token)
secondary steps       one per code longer than the       128 x ``job_in_len``
                      primary index (10 bits or more)
repeat holds          two per repeat symbol (3 bits or   128 x ``job_in_len``
                      more)
block ends            one per block (4 bits or more)     128 x ``job_in_len``
code-length build     29 per dynamic header              128 x ``job_in_len``
table build           164 per dynamic header, and 164    128 x ``job_in_len``,
                      for a fixed block whose tables     and 1,024 for the
                      are not kept                       first of a job
header that fails     one per job                        1,024
input waits           2 from the first beat to the       the input beats and
                      window, then one per beat that     1,024
                      joins the window in a stored
                      block
token credit waits    ceil(L/8) per match of L bytes,    2 x OUT_BYTES and
                      one per token without bytes        1,024
                      (START, END and the tokens
                      dropped after an error)
job start and end     START, trailing check, END,        1,024
                      drain and done, then the copy
                      engine's flush (5 cycles and a
                      beat), its done (2) and the push
====================  =================================  ======================

Fixed tables are kept until a dynamic header loads the builders, so a fixed
block rebuilds them only as the first fixed block of a job or as the first
after a dynamic header. A valid dynamic block holds at least 46 bits (the 29
bits of its fields and the code-length code at HCLEN 4, two repeat symbols
of 8 bits for the 258 lengths at least, and end of block), so the builds
after it cost at most (29 + 2 x 164) / 46, below 8 cycles per bit. With the
other classes, a job spends at most 10 decoder cycles per input bit (80 per
byte), against the 128 per byte of the datasheet. Beyond the copy engine's
share, the cycles left are constant per job and fit the 1,024.

The heaviest stream found (``dfl_dec_cycle_bound``) repeats a short dynamic
block that the decoder accepts (HLIT 257, HDIST 1, HCLEN 18 and only end of
block coded, 90 bits) and an empty fixed block (10 bits). A pair takes
359 cycles, 96 % of the 374 cycles of its stage bounds, and 64 pairs reach
22 % of the datasheet bound. No stream can come close to the datasheet bound,
because the per-bit sum above leaves more than a third of it unused.

9 Copy Engine
=============

9.1 Pipeline
------------

The copy engine (``ade_dfl_copy``) turns the decoder's tokens into the bytes
of ``inflate_out``. Tokens pass a two-entry queue, so no decoder path reaches
the checks, and are then checked and loaded into the current-token register.
From there the engine plans one chunk of up to eight bytes per cycle, fills
the chunk's lanes in the next cycle, and packs whole words into output beats
in the cycle after that. The stages are listed in the following table.

==========  ==================  ===================================================
Stage       Module              Work
==========  ==================  ===================================================
intake      ade_dfl_copy        two-entry token queue (``ade_fifo``)
check       ade_dfl_copy        distance and limit checks, START and END, job
                                counters, ``copy_dec_stop``
plan        ade_dfl_copy        current token, chunk size, source position, ring
                                indices, history bank read
lanes       ade_dfl_copy_lane   chunk bytes from the literal, the recent-byte ring
                                or the history banks; ring write
beat        ade_dfl_copy_lane   pending beat, end-of-job flush, history bank write
output      ade_dfl_copy_out    four-beat output queue, CRC-32, byte count,
                                completion
==========  ==================  ===================================================

The plan, lane and beat stages share one advance signal. It is low while the
output queue is full and while a job end still has beats to queue, and every
stage then holds its registers, so a stall never reorders bytes or history
writes.

A literal token is planned as one chunk of its count. A match of length L
is planned as ceil(L/8) chunks of eight bytes, the last one shorter. The
next token is loaded in the cycle that plans the last chunk of the current
one, so the engine takes one token per cycle and copies a match at eight
bytes per cycle. Chunks are not aligned to the output words. A chunk of at
most eight bytes completes at most the word in which it starts.

9.2 Checks
----------

The check stage keeps two counters per job: the bytes accepted so far
(which every earlier token will send) and the bytes still allowed by the
output limit. START sets them from ``job_out_max`` and clears the error. The
checks are these, in this order for a match.

1. A match with distance zero, above INF_WINDOW or above the accepted bytes
   fails with DISTANCE.
2. A match longer than the allowed bytes fails with OVERRUN and sends none
   of its bytes.
3. A literal token with more bytes than allowed sends the allowed ones and
   fails with OVERRUN.

A distance of zero never comes from the decoder, and is refused so the ring
is never read at the position being written. When a match breaks both
rules, DISTANCE is reported, because the distance is decoded first. The
first error is kept, ``copy_dec_stop`` is raised from the next cycle, and
every further literal and match token of the job is taken and dropped.
``copy_dec_stop`` is held low while an END token waits in the token queue,
because the decoder may then be decoding the next job. END
clears the stop in the cycle after it is taken and carries the job's status
to the beat stage: the engine's own error if there is one, else the END
token's status.

9.3 History
-----------

Every byte is written into a recent-byte ring of 32 flops at its output
position modulo 32. Completed words are written into two history banks, one
for even and one for odd words, each INF_WINDOW/16 words of 64 bits in an
``ade_ram_1r1w``. The two words under any eight source bytes are then read
in one cycle, and the lane stage rotates them into place.

A match with a distance of up to 32 takes its bytes from the ring, which
holds every byte before the chunk being filled. For a distance below eight,
lane i reads the source byte at offset i mod d, which replicates the
pattern within the chunk. A match with a longer distance reads the banks.
A word reaches the banks three cycles after the chunk that completes it is
planned, so a bank read sees every byte that lies 24 or more bytes before
the chunk, and a distance above 32 keeps the source 26 or more bytes before
it. Reads and
writes of the banks never meet on one word that is used.

Bank addresses are output positions modulo INF_WINDOW, counted from zero in
every job. A match source lies within the job's own output and within the
window, so no byte of an earlier job is ever read, and the banks need no
clearing.

9.4 Beats
---------

A completed word waits as the pending beat until the next word completes or
the job ends, because only the end decides whether it carries ``tlast``.
At the end, the beat stage queues up to three beats, one per cycle, while
the pipeline holds:

1. the pending beat, with ``tlast`` if the job succeeded and has no partial
   word;
2. the partial word, with ``tkeep`` covering its bytes, its unused lanes
   zero and ``tlast`` if the job succeeded;
3. the error beat if the job failed, or the null beat if it succeeded
   without a byte.

The output queue holds four beats. A sent beat is registered and then enters
the CRC-32 step (``ade_dfl_crc``) in the next cycle. ``copy_ctl_done`` is
pulsed two cycles after the last beat is sent, with the status, the count of
sent bytes and the CRC.

The CRC-32 step, which the matcher shares, takes up to eight bytes per cycle
without a chain of byte steps. The running value is XORed into the first
four bytes of the beat, and the beat's bytes are moved to the end of an
eight-byte block behind zero bytes, which leave a zero value unchanged. One
fixed XOR matrix of the 64 block bits then gives the new value for every
byte count, and for a count below four the value bits not yet consumed are
shifted in beside it. The loop through the CRC register is then a byte
shift and one XOR tree per bit.

9.5 Performance
---------------

The figures of the following table hold by construction, with the decoder
offering a token in every cycle and ``inflate_out_tready`` high.

==========================================  =====================================
Figure                                      Value
==========================================  =====================================
tokens taken per cycle                      1 (a match holds the next token for
                                            ceil(L/8) cycles)
bytes per cycle, literal token of n bytes   n
bytes per cycle, match of length L          L / ceil(L/8), 7.8 at L = 258
token taken to its first beat queued        4 cycles (a full beat then waits as
                                            the pending beat)
END taken to its last beat on the output    5 cycles, plus one per extra beat
                                            of the flush
last beat sent to ``copy_ctl_done``         2 cycles
==========================================  =====================================

9.6 Memories
------------

The history banks are two ``ade_ram_1r1w`` of INF_WINDOW/16 words by 64
bits. In the default build each is 2,048 x 64 on 32 fakeregfile_64x64
tiles, and in the minimum build 256 x 64 on 4 tiles. The ring, the token
queue (2 x 70 bits) and the output queue (4 x 82 bits) are flops.
