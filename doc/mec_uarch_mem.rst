Memory Port
===========

Structure
---------

The memory port (``ade_mec_mem``) is the AXI4 master of the block. It turns
the read and write commands of the request unit and the tree unit into INCR
bursts of 16-byte beats, sends the W beats in AW order, and routes every R
beat and B by its ID. AR, AW and W leave from registers, R enters through a
skid buffer and B through a register. The storage is listed in the following
table.

=============  ============================================================  ==========
Part           Contents                                                      Size
=============  ============================================================  ==========
AR register    ID, address, len of the next read                             1
AW register    ID, address, len, and the W order entry of the next write     1
u_w_order      ``ade_fifo`` of W order entries: kind, and the beat and        8
               strobes of a MAC write
u_wdata        ``ade_fifo`` of ciphertext blocks from the XTS unit           32 blocks
W register     beat, strobes, last and kind of the next W beat               1
u_r_skid       R beat parked while its tweak is missing                      1
B register     ID and response of the last B                                 1
beat counts    2-bit beat number per data ID and per node ID                 REQ_DEPTH
                                                                             + 2^SLOT_W
=============  ============================================================  ==========

IDs and bursts
--------------

Every ID is {kind, index} with the kind of ``mem_kind_e`` and the index the
request tag or the tree slot. The transactions are listed in the following
table.

==========  =====  ===============================  ===============================
Kind        len    Address                          W beats
==========  =====  ===============================  ===============================
DATA        3      command address                  4 blocks of ``u_wdata``, all
                                                    strobes
MAC         0      command address rounded down to  the command's beat and strobes
                   16 bytes
NODE        3      command address                  4 beats of ``tree_mem_wbeat``,
                                                    all strobes
==========  =====  ===============================  ===============================

The request unit gives a MAC command the address META_BASE + 8i. The port
rounds it down to the beat, and the checker takes address bit 3 of a read
command, or the strobes of a write command, as the half of the beat that the
transaction covers.

Arbitration
-----------

The plan sets no priority between node reads and request reads, so node
reads go first on AR and write-backs go first on AW. Every request behind a
walk waits for its node read, and a fetch may wait for the entry a write-back
frees. Neither starves the request unit, because a walk has at most one node
read in flight and the write-back table holds WALKS + 2 nodes. A command is
taken when the address register is free or leaves in the same cycle, and only
in INIT, READY or FLUSH with no zeroize in progress.

W order
-------

The AW register also holds the W order entry of its write. The entry enters
``u_w_order`` in the cycle the AW is sent, so a W beat is never offered
before its AW. An AW is loaded only while fewer than MEM_WQ_LINES AWs owe W beats,
counted from the load to the last W beat, so the queue never overflows. The W
register loads the next beat of the head entry when its source has one: the
data queue for DATA, the tree unit for NODE, and the entry itself for MAC.
``mem_req_wline_sent`` pulses one cycle after the last beat of a DATA burst
has been sent.

Once the block is LOCKED or OFF, or a zeroize is in progress, the port stops
waiting for write data: the beats still owed by sent AWs leave with zero data
and no strobes, the data queue is drained, and ``tree_mem_wbeat_ready`` is
high. The data of those writes may never come, and a write without all its
beats would leave its B, and with it ``mem_ctl_idle``, waiting for ever. The
memory image is not defined after a lock or a zeroize.

R and B routing
---------------

``mem_rready`` is the skid buffer's ready, a flop. A beat at the skid output
is routed by its kind in one cycle, as listed in the following table.

==========  ================================================================
Kind        Outputs
==========  ================================================================
DATA        ``mem_xts_cipher`` (valid/ready, ctx = {0, tag}), and with it
            ``mem_mac_rd_block`` (ctx = {0, tag}) and ``mem_req_rbeat``
MAC         ``mem_req_rbeat``
NODE        ``mem_tree_rbeat`` and ``mem_mac_rd_block`` (ctx = {1, slot})
==========  ================================================================

A DATA beat waits at the skid output while the XTS unit is not ready, and
the next beat from memory is parked in the skid buffer, so ``mem_rready``
falls only behind a waiting data beat. Beats of one ID arrive in order, so
the beat number is a 2-bit count per ID, cleared by the last beat. A beat
with a response other than OKAY carries ``error``. B is taken in every cycle
after reset, registered and sent to the request unit (DATA and MAC) or the
tree unit (NODE). During a zeroize every R beat and B is taken and dropped,
so a data beat offered to the XTS unit is withdrawn when a zeroize starts.

Idle
----

``mem_ctl_idle`` is high when the AR and AW registers are empty, no read is
outstanding from its AR until its last beat has left the skid buffer, no
write is outstanding from its AW until its B, and the B register is empty.
The counts are 8 bits wide.

Assertions
----------

The checker ``ade_mec_mem_chk`` holds the following assertions.

===================  ==========================================================
Assertion            Property
===================  ==========================================================
a_ar_hold,           AR, AW and W stay valid and stable until ready
a_aw_hold, a_w_hold
a_ar_shape,          size 16 bytes, INCR, len 0 for MAC and 3 otherwise, no
a_aw_shape           reserved kind
a_bready             ``mem_bready`` is high in every cycle after reset
a_rready_data        ``mem_rready`` is low only behind a data beat
a_rready_zeroize     ``mem_rready`` is high from the second cycle of a zeroize
a_rready_bound       ``mem_rready`` is never low for 64 cycles in a row
a_cipher_hold        a data beat offered to the XTS unit stays until taken,
                     unless a zeroize starts
a_wdata_room         the data queue has room for every block the XTS unit
                     sends
a_issue              no AR or AW is loaded outside INIT, READY and FLUSH or
                     during a zeroize
a_wbeat_hold         a node beat offered by the tree unit stays until taken
a_order_read         no AR covers bytes of an outstanding write
a_order_write        no AW covers bytes of an outstanding read or write
a_mac_strobes        a MAC write strobes exactly one half of its beat
a_ar_id_free,        no ID is reused while a transaction with it is
a_aw_id_free         outstanding
a_w_after_aw         every W beat belongs to a sent AW, in AW order, with
                     WLAST on its last beat
a_r_known,           the memory answers only outstanding IDs, with len + 1
a_b_known            R beats and RLAST on the last, and B after the last W
                     beat
a_idle               ``mem_ctl_idle`` implies no outstanding transaction
===================  ==========================================================

A transaction is outstanding from its address handshake until its last R beat
or its B. The checker keeps the byte range of every outstanding transaction
by ID in 8-byte granules: 64 bytes for DATA and NODE, 8 bytes for MAC.
