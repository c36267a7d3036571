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
finds an error until it takes the job's END token. The decoder then stops
decoding, sends END (its status is not used) and drains the input packet.
The decoder pulses ``dec_ctl_done`` with the input byte count once the packet
has been taken up to ``tlast``. The copy engine pulses ``copy_ctl_done`` with
the status, the output byte count and the CRC once the last beat of the
output packet has been sent.
