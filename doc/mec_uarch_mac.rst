MAC Unit
========

Design
------

The MAC unit (``ade_mec_mac``) computes the GMAC tags of data lines and
nodes. It has two GHASH lanes of the same design (``ade_mec_mac_lane``). The
read lane serves line reads and node fetches, and the write lane serves line
writes and node write-backs. Each lane multiplies one block by one power of H per cycle
and keeps one accumulator per context, so the blocks of many lines and nodes
can arrive interleaved and in any order.

A tag over four blocks A_0 to A_3 of additional data is

   A_0 H^5 + A_1 H^4 + A_2 H^3 + A_3 H^2 + L H + pad

in GF(2^128), where L is the length block (512 bits of additional data for a
line, 448 for a node) and the pad is AES(KM, J0) from the XTS unit. Every
block is therefore multiplied independently by H^(5 - j), with j its beat,
and the products, the pad and the length-block product L H are added into
the context. The control unit writes H^2 to H^5 and the two products L H on
``ctl_mac_hpow_write``, and they are held in six registers of 128 bits.

GCM keeps the coefficient of x^0 in the top bit of byte 0. The multiplier
works with bit i holding x^i, so every byte is bit-reversed on the way in
(blocks, powers, pads) and on the way out (accumulators), which costs only
wiring. The powers and length products are held as written.

Contexts
--------

A context is named by ``ctx``. With ``ctx[TAG_W]`` clear it is the data line
of request entry ``ctx[TAG_W-1:0]``, and with it set it is the node of walk or
write-back slot ``ctx[TAG_W-1:0]``. The contexts of each lane are listed in
the following table.

==========  ====================  ==================  ======================
Lane        Data contexts         Node contexts       Tag ports
==========  ====================  ==================  ======================
read        REQ_DEPTH             WALKS               ``mac_req_rd_tag``,
                                                      ``mac_tree_rd_tag``
write       REQ_DEPTH             WB_DEPTH            ``mac_req_wr_tag``,
                                                      ``mac_tree_wr_tag``
==========  ====================  ==================  ======================

Each context has a 128-bit accumulator, a mask of the beats that have been
added and a pad flag. A context finishes when all four beats and its pad have
been added, in any order. Its tag is then sent and the context is emptied for
its next use. A context must finish before it is used again. A producer that
abandons a line or node after an error must still send its remaining beats
and its pad, because otherwise only a zeroize empties the context.

The read lane takes every beat on ``mem_mac_rd_block``. The write lane takes
``xts_mac_wr_block``, which cannot wait, and otherwise ``tree_mac_wr_block``,
whose ready is low in every cycle in which the XTS unit sends a block. Pads
arrive on ``xts_mac_pad`` and go to the lane named in them. Bytes 56 to 63 of
a node (bytes 8 to 15 of beat 3) are zeroed before the multiply.

Lane pipeline
-------------

The stages of a lane are listed in the following table.

=====  ===================================================================
Stage  Work
=====  ===================================================================
0      node byte mask, bit reversal, power H^(5 - j) by beat, operand
       registers
1      partial products of the multiplier (``ade_ghash_mul`` of
       ``rtl/common``, four groups of 32 rows)
2      combine and reduce, product register
3      accumulator update: product, and pad when one arrives for the
       context, XORed in
4      finish: the lowest-numbered finished context (data contexts
       first), its accumulator bit-reversed and XORed with L H, tag
       register
=====  ===================================================================

A pad is added to its accumulator in the cycle it arrives, without its own
register. A product and a pad may meet in one accumulator in the same cycle.
The finish takes one context per cycle in each lane, through a one-hot pick
and an AND-OR read of the accumulators. The two tag ports of a lane share one
register, and ``ctx[TAG_W]`` of the finished context selects which valid is
raised. A context needs four blocks, so at most one context finishes per four
blocks of a lane and the finish keeps up. Unless lower-numbered contexts
finish in the same cycles, the tag leaves five cycles after the last block of
its context, or two cycles after its pad if the pad is last.

Zeroize
-------

While ``ctl_zeroize`` is high, every power register, accumulator, beat mask,
pad flag and pipeline register is cleared, the inputs are dropped and no tag
leaves. ``mac_ctl_zeroized`` is high from the fourth cycle of the zeroize
until it ends, after the multiplier's partial-product registers have also
been cleared by the empty operand stage.

Figures
-------

The unit's figures are listed in the following table.

=======================================  ========================================
Figure                                   Value
=======================================  ========================================
blocks per lane                          1 per cycle
tag after the last block                 5 cycles at the least
tag after a last pad                     2 cycles at the least
read lane accumulators                   (REQ_DEPTH + WALKS) x 128 flops
write lane accumulators                  (REQ_DEPTH + WB_DEPTH) x 128 flops
powers and length products               6 x 128 flops
zeroize acknowledge                      fourth cycle of the zeroize
=======================================  ========================================

Checks
------

The checker modules bound into the unit check that ``tree_mac_wr_block``
holds its payload until taken and gives way to the XTS unit, that tree blocks
name node contexts and XTS blocks data contexts, that node contexts are in
range for their lane, that every beat and pad is added to a context once per
use and never to a finished context, that the finish picks one finished
context, that no finished context waits more than twice the lane's context
count, that an empty context holds a zero accumulator, and that after the
acknowledge the powers and all lane state are clear and no tag leaves.
