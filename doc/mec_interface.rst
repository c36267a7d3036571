============================================================
Addison-CTE Memory-Encryption Controller Interface Datasheet
============================================================

1 Overview
==========

The memory-encryption controller sits inline between a host AXI4 port and a
memory AXI4 port and protects one region of external memory. Every 64-byte
data line is encrypted with XTS-AES (IEEE 1619) and carries a 64-bit MAC.
Every line has a 56-bit write counter, and the counters sit in a tree of
counter nodes in memory whose top counters are held on chip, so a line or a
node replayed from an older memory image fails its check. The block is a
block of its own (top module ``ade_mec_top``, no parameters) and does not
depend on the record engine or the DEFLATE engine.

The block has one clock and one active-low reset, asserted asynchronously.
The release must be synchronous to ``clk``, and the integrator provides the
synchronizer. All ports are synchronous to ``clk``.

The build parameters are set per file list (``ADE_MEC_*`` defines) and are
listed in the following table.

==============  =======  ========  =====  ==========================================
Parameter       Default  Range     Min    Meaning
==============  =======  ========  =====  ==========================================
MAX_LINES_LOG   27       12 to 27  12     log2 of the lines of the largest region
REQ_DEPTH       32       8 to 32   8      host requests in flight
META_ENTRIES    64       16 to 64  16     metadata cache entries
WALKS           4        2 to 4    2      tree walks in flight
==============  =======  ========  =====  ==========================================

The derived constants used below are listed in the following table. LINES_LOG
is the register of section 9.

================  ==============================================================
Constant          Value
================  ==============================================================
HADDR_W           MAX_LINES_LOG + 6, host address bits
N                 2^LINES_LOG, lines of the region
REGION_BYTES      64 x N
LEVELS            ceil((LINES_LOG - 3) / 3), node levels in memory
NODES(m)          2^(LINES_LOG - 3(m + 1)), nodes of level m (0 <= m < LEVELS)
ROOTS             NODES(LEVELS - 1), root counters held on chip (2, 4 or 8)
CTR_MAX           2^56 - 1, the limit of every counter
ZEROIZE_CYCLES    4 x REQ_DEPTH + 64 (192 at the default build, 96 at the
                  minimum build)
================  ==============================================================

The cache makes progress for every region when META_ENTRIES is at least
WALKS x ceil((MAX_LINES_LOG - 3) / 3) + 2. Both shipped builds meet this rule
(34 of 64 entries and 8 of 16 entries).

2 Ports
=======

2.1 Port list
-------------

The ports are listed in the following table. The host port and the memory port
carry the AXI4 signals named, and no others.

===================  =====  ============  ===============================================
Port                 Dir    Width         Description
===================  =====  ============  ===============================================
clk                  in     1             clock
rst_n                in     1             reset, active low
s_axil_aw*           in     12 address    AXI4-Lite write address (awvalid, awready)
s_axil_w*            in     32 data       AXI4-Lite write data (wstrb ignored)
s_axil_b*            out    2 resp        AXI4-Lite write response, always OKAY
s_axil_ar*           in     12 address    AXI4-Lite read address
s_axil_r*            out    32 data       AXI4-Lite read data, rresp always OKAY
key_valid/ready      in     1             key port handshake
key_sel              in     2             0 K1, 1 K2, 2 K3, 3 NONCE
key_256              in     1             1 for a 256-bit key, ignored for NONCE
key_data             in     256           key or nonce
host_aw*             in     HADDR_W addr  host write address: awid (8), awaddr,
                                          awlen (8), awsize (3), awburst (2),
                                          awlock, awcache (4), awprot (3)
host_w*              in     128 data      host write data: wdata, wstrb (16), wlast
host_b*              out    2 resp        host write response: bid (8), bresp
host_ar*             in     HADDR_W addr  host read address, fields as host_aw*
host_r*              out    128 data      host read data: rid (8), rdata, rresp (2),
                                          rlast
mem_aw*              out    40 addr       memory write address: awid (8), awaddr,
                                          awlen (8), awsize (3), awburst (2)
mem_w*               out    128 data      memory write data: wdata, wstrb (16), wlast
mem_b*               in     2 resp        memory write response: bid (8), bresp
mem_ar*              out    40 addr       memory read address, fields as mem_aw*
mem_r*               in     128 data      memory read data: rid (8), rdata, rresp (2),
                                          rlast
irq                  out    1             level interrupt
===================  =====  ============  ===============================================

Every channel uses valid and ready, and transfers in a cycle where both are
high. On every bus byte n of a beat is bits 8n + 7 to 8n, and ``key_data``
byte n is bits 8n + 7 to 8n. ``host_awcache``, ``host_awprot``,
``host_arcache`` and ``host_arprot`` are ignored.

2.2 Key port
------------

A key write carries one of K1, K2 and K3 (the XTS data key, the XTS tweak key
and the MAC derivation key) or the 128-bit nonce of the next INIT. A 128-bit
key and the nonce use ``key_data[127:0]`` and ignore the upper half. The byte
string of a key is ``key_data`` byte 0 first, which is the order OpenSSL takes
a key in. Keys are never readable from any port.

``key_ready`` is high in every cycle once it has risen after reset (section
11), so every key write is accepted. A key write is stored only when STATE reads OFF with no zeroize in
progress. It then replaces that key (with its size) or the nonce and marks it
loaded. A key write in any other state is dropped and logs KEY. The loaded
marks are cleared by reset, by zeroize and by an INIT that is accepted. A
refused INIT leaves them. The keys themselves stay in use from an accepted
INIT until zeroize or reset.

3 Host Port
===========

3.1 Bursts
----------

The host port is an AXI4 slave with region-relative addresses. It takes INCR
and WRAP bursts of any size up to 16 bytes that stay within one 64-byte line.
A burst of 2^size bytes per beat and len + 1 beats at address A is valid when
all of these hold:

- ``burst`` is INCR or WRAP, and ``size`` is at most 4.
- INCR: Align(A, 2^size) + (len + 1) x 2^size lies at most at the end of the
  line holding A, where Align(x, s) rounds x down to a multiple of s.
- WRAP: A is a multiple of 2^size, len is 1, 3, 7 or 15, and
  (len + 1) x 2^size is at most 64.

A burst with A at or above REGION_BYTES is an address error, and any other
burst that is not valid is a burst error (section 3.4). ``lock`` is ignored,
so an exclusive access completes as a normal access with OKAY, which an AXI
master takes as a failed exclusive. EXOKAY is never returned.

3.2 Beats and lanes
-------------------

Beat n of a burst (n from 0 to len) has the address A(n) given in the following
table, with S = 2^size.

======  ==============================================================
Burst   Address of beat n
======  ==============================================================
INCR    A for n = 0, Align(A, S) + n x S for n above 0
WRAP    W + ((A - W + n x S) mod ((len + 1) x S)), where
        W = Align(A, (len + 1) x S)
======  ==============================================================

The active lanes of beat n are the byte lanes from A(n) mod 16 up to
(Align(A(n), S) + S - 1) mod 16. A write beat writes the bytes of the line at
its active lanes whose ``wstrb`` bit is set. Strobes outside the active lanes
are ignored. A read beat carries on ``rdata`` all 16 bytes of the line's
16-byte block at Align(A(n), 16), so the lanes outside the active ones carry
the neighbouring bytes of the same line.

A write burst is a full-line write when its written bytes cover all 64 bytes
of the line. Every other write, including one whose strobes are all low, is a
partial write.

3.3 Channels and order
----------------------

A read burst joins the block when its AR is accepted, and a write burst joins
when its last W beat is accepted. When a read and the last W beat of a write
are accepted in the same cycle, the write joins first. The join order is the
order in which the block serves requests, as section 6 states.

- W beats are accepted only for an accepted AW, in AW order, and never in the
  cycle its AW is accepted. The block counts the beats of each burst by its
  ``awlen`` and ignores ``wlast``.
- Read bursts are answered on R in the order of their ARs, across all IDs. The
  beats of one burst are sent in beat order and are not interleaved with
  another burst. ``rid`` is the AR's ID and ``rlast`` marks beat len.
- Write bursts are answered on B in the order of their AWs, across all IDs,
  with one response each. ``bid`` is the AW's ID.
- Every accepted burst is answered, and every read burst with exactly len + 1
  beats.

``host_arready`` and ``host_awready`` may be low while the request table or
the response order is full. A response waits for ``host_rready`` or
``host_bready`` without a limit, and the burst behind it waits too.

3.4 Responses
-------------

Each burst is checked at acceptance, in the order of the following table, and
the first check that fails decides its response. A burst that fails a check
has no effect on the region, and its W beats are taken and dropped. A failed
read returns len + 1 beats, each with the response of the table and zero data.

=========================================  ==========  =========================
Condition at acceptance                    Response    Error (section 8)
=========================================  ==========  =========================
STATE not READY or FLUSH                   SLVERR      STATE
A at or above REGION_BYTES                 DECERR      counted in DECERR_COUNT
burst not valid (section 3.1)              SLVERR      BURST
otherwise                                  served      as section 5
=========================================  ==========  =========================

A served burst is answered OKAY, or SLVERR with zero data on every read beat
when it fails in service (section 8). A zeroize in progress takes precedence
over every row (section 10).

4 Memory Layout and Cryptography
================================

4.1 Layout
----------

Host address a maps to memory address DATA_BASE + a, and its line index is
i = a / 64. The metadata area starts at META_BASE and holds the MAC area
followed by the node levels. The addresses are listed in the following table.

=====================  ========================================================
Item                   Memory address
=====================  ========================================================
data line i            DATA_BASE + 64 i, 64 bytes
MAC of line i          META_BASE + 8 i, 8 bytes
level 0                NODE_BASE(0) = META_BASE + 8 N
level m + 1            NODE_BASE(m + 1) = NODE_BASE(m) + 64 x NODES(m)
node j of level m      NODE_BASE(m) + 64 j, 64 bytes
end of the metadata    META_END = NODE_BASE(LEVELS)
=====================  ========================================================

Level-0 node j holds the counters of lines 8j to 8j + 7. Level-m node j above
level 0 holds the counters of the level m - 1 nodes 8j to 8j + 7, its
children. The counter of a top-level node j (level LEVELS - 1) is root counter
j, held on chip. The counter that covers a line or a node is its parent
counter. A node is laid out as listed in the following table.

==========  ===================================================================
Bytes       Contents
==========  ===================================================================
7k to 7k+6  counter k (k from 0 to 7), 56 bits little-endian
56 to 62    node MAC, the first 7 bytes of its tag
63          written 0 and ignored on read
==========  ===================================================================

INIT refuses a configuration in which [DATA_BASE, DATA_BASE + REGION_BYTES)
and [META_BASE, META_END) overlap, or either one ends past 2^40.

4.2 Keys
--------

K1, K2 and K3 are all 128 bits or all 256 bits. The MAC key KM of an INIT is
derived from K3 and the nonce, where D0 is the nonce and D1 is the nonce with
byte 15 XORed with 0x01:

- 128-bit keys: KM = AES-128(K3, D0).
- 256-bit keys: KM = AES-256(K3, D0) || AES-256(K3, D1), the block of D0 being
  KM bytes 0 to 15.

The hash key is H = AES(KM, 0^128), with AES of the size of the keys.

4.3 Data encryption
-------------------

Line i is one XTS-AES data unit of 64 bytes with key 1 K1, key 2 K2 and the
data unit sequence number i as a 16-byte little-endian value. The tweak is
T = AES(K2, i), and block b (bytes 16b to 16b + 15, b from 0 to 3) is
C_b = AES(K1, P_b XOR T_b) XOR T_b with T_b = T x alpha^b in GF(2^128) by
IEEE 1619. This is OpenSSL's XTS cipher on the 64-byte line with i as its IV.
A line is encrypted and decrypted as a whole, whatever part of it a burst
touches.

4.4 MACs
--------

Every MAC is the first bytes of the AES-GCM tag under KM with a 12-byte IV,
an empty plaintext and additional data A, that is
GHASH(H, A, empty) XOR AES(KM, J0) with J0 = IV || 00 00 00 01. The IV bytes
are listed in the following table.

========  ======================================================================
IV bytes  Contents
========  ======================================================================
0 to 6    counter, little-endian: the line counter, or the parent counter of
          the node
7         kind: 0 for a data line, m + 1 for a node of level m
8 to 11   index, little-endian: line index i or node index j
========  ======================================================================

The MACs are listed in the following table.

==========  ======================  ======================  ========================
MAC         Additional data         Stored                  Length
==========  ======================  ======================  ========================
data        the 64 ciphertext       MAC area, line i        first 8 tag bytes
            bytes of line i
node        node bytes 0 to 55      node bytes 56 to 62     first 7 tag bytes
==========  ======================  ======================  ========================

5 Operation
===========

5.1 States
----------

The block states are listed in the following table, with the STATE code of
section 9.

======  =======  ======================  =====================  ======================
Code    State    Entered by              Host bursts            Leaves to
======  =======  ======================  =====================  ======================
0       OFF      reset, zeroize end      SLVERR (STATE)         INIT
1       INIT     accepted INIT command   SLVERR (STATE)         READY, LOCKED
2       READY    INIT end, FLUSH end     served                 FLUSH, LOCKED
3       FLUSH    FLUSH command in READY  accepted and held      READY, LOCKED
                                         until READY
4       LOCKED   a lock cause (5.7)      SLVERR (STATE)         OFF by zeroize
======  =======  ======================  =====================  ======================

A zeroize leads from every state to OFF (section 10). The configuration
registers can be written only while STATE reads OFF.

5.2 Commands
------------

A write to CMD acts on each of its set bits in the order ERR_CLEAR, ZEROIZE,
INIT, FLUSH. When ZEROIZE is set, INIT and FLUSH in the same write are
ignored. The commands act as listed in the following table.

=========  ===================  ================================================
Command    Acts in              Otherwise
=========  ===================  ================================================
INIT       OFF, no zeroize in   refused with KEY, no change
           progress
FLUSH      READY                no effect, no error
ZEROIZE    every state          a second ZEROIZE during a zeroize has no effect
ERR_CLEAR  every state          (always acts)
=========  ===================  ================================================

5.3 INIT
--------

INIT is refused, and logs KEY with no other change, when any of these holds:

- STATE is not OFF, or a zeroize is in progress.
- K1, K2, K3 or the nonce has not been loaded since the last reset, zeroize or
  accepted INIT.
- K1, K2 and K3 were not all loaded with the same size.
- K1 equals K2.
- LINES_LOG is outside 9 to MAX_LINES_LOG.
- The data area and the metadata area overlap, or one of them ends past 2^40.

An accepted INIT enters INIT, clears the loaded marks, the traffic counters
(CNT_READS to CNT_HITS), the root counters and the metadata cache, derives KM
and H and expands every key. The init engine then writes every node of every
level, each with zero counters and its MAC under parent counter 0, as
64-byte writes in any order. It writes no data line and no MAC of the MAC
area, because every line counter is zero. With the memory write channel
always ready, the first node write is issued within 256 cycles of the INIT
command. Node writes then follow as fast as the node signing and the memory
write IDs allow, at most one node per 4 cycles. The rate is measured by
``make test`` and reported in the README. The block
enters READY, and sets INIT_DONE, when every node write has returned OKAY. A
node write that returns an error logs MEM_WRITE and locks the block.

The configuration, the key size and LOCK_ON_FAIL in force are those read at
the INIT, and they hold until the next INIT.

5.4 Reads
---------

Every line has a counter, zero after INIT. A read of a line whose counter is
zero returns zeros, with no memory access for the line and no MAC check. A
read of any other line fetches the data line and its MAC, checks the MAC with
the line's counter and decrypts the line. When the MAC matches, the burst is
answered OKAY with the plaintext. No R beat leaves before its line's MAC check
has passed.

5.5 Writes
----------

A full-line write encrypts the new line and writes it with its MAC under the
incremented counter. A partial write first reads and checks the line as in
section 5.4 (a line with counter zero reads as zeros, with no memory access),
merges the written bytes, and then writes like a full-line write. B is sent
once both memory writes have returned OKAY, so a read that joins after the B
sees the new line.

A write whose line counter is CTR_MAX is refused at its lookup with SLVERR,
logs COUNTER and makes no memory access and no change. A partial write whose
check fails is answered SLVERR and writes nothing. A write answered OKAY
increments its line counter by exactly one, and a write answered with an error
leaves it, so a data IV is never used twice. After a MEM_WRITE error the block
is locked and the image is not defined (section 5.7).

5.6 The counter tree
--------------------

The controller holds up to META_ENTRIES nodes in its metadata cache, which is
empty after INIT. A node is fetched from memory and checked against its parent
counter only when a request needs it and it is not cached, and only a node
that passes is cached. Only a request that passes the checks of section 3.4
looks up a node. A node is cached only while its parent is cached, and a node
is evicted only when a fetch finds no free entry. A cached node whose counters
have changed since it was last written is dirty. A dirty node is written back
when it is evicted or flushed. Its parent counter is incremented first, and
the node is signed with the new parent counter, so a node IV is never used
twice. A write-back whose parent counter is already CTR_MAX logs PARENT and
locks the block.

The following rules follow from these and are relied on by the tests:

- When no more than META_ENTRIES distinct nodes have been looked up or fetched
  since INIT, no node has been evicted, and every write-back happened in a
  FLUSH.
- A node none of whose lines has been looked up since INIT is not cached, so
  the next request below it fetches it.
- A node whose fetch failed is not cached, and it stays uncached until a
  fetch of it passes.

5.7 FLUSH and LOCKED
--------------------

FLUSH waits for every request that joined before the command, and for every
write whose AW was accepted before it (which waits for its W beats), to be
answered. A burst taken in the cycle in which the FLUSH command takes effect
counts as taken before it. FLUSH then writes back every dirty node, level 0
first and every level before the one above it, and leaves the nodes cached and
clean. Host bursts accepted during FLUSH are held and are served in join order
once the block is READY again. After FLUSH_DONE the memory image and the root
counters are consistent: every node in memory passes its check against its
parent counter in memory or on chip, and every line's MAC passes against the
counter in its level-0 node.

The block locks in any of these cases:

- A DATA_MAC or NODE_MAC error while LOCK_ON_FAIL is 1.
- A PARENT error.
- A MEM_WRITE error.

From the cycle the block enters LOCKED it issues no new memory transaction,
sets the LOCKED interrupt bit and raises no error other than STATE and KEY.
Every request not yet answered is answered with SLVERR and zero data, except
that a read burst whose first beat has been sent finishes as it began. The
memory image is then not defined. LOCKED is left only by a zeroize.

6 Requests That Meet
====================

6.1 One line
------------

Requests to one line are served in join order (section 3.3) whatever their
IDs. A request waits while an earlier-joined request to the same line, of
which either one writes, is unanswered or has memory traffic outstanding.
Hence:

- A read that joins after a write's B has been sent returns the written line.
- A read and a write of one line that are in flight together return the line
  as it was before the write when the read joined first, and the written line
  when the write joined first. A read never returns a mix of two writes.
- Two writes of one line take effect in join order, each on the line that the
  one before it left, so the bytes of both partial writes survive where they
  do not overlap.

A burst taken during FLUSH is served after every write that the FLUSH waits
for, and so a read of such a write's line returns the written line.

Requests to different lines are independent, and their responses keep only
the channel order of section 3.3.

6.2 One node
------------

Requests to lines of one node are served as requests to different lines. Each
write increments its own line counter by exactly one, whatever the order in
which the writes reach the node. A fetch of a node whose write-back is in
flight waits for the write-back to return, so every fetch reads the last
written node.

6.3 One register
----------------

A register access and a hardware event that meet on one register in one cycle
have the outcomes given in the following table.

============================================  ======================================
Meeting in one cycle                          Outcome
============================================  ======================================
read and write of one register                the read returns the value before the
                                              write
read of a register and an event that          the read returns the value before the
changes it (a count, a log, a state)          event
CMD ERR_CLEAR and an error raised             the clear acts first, so the error is
                                              logged and counted afresh
CMD INIT and a traffic counter increment      the clear acts first, so the counter
                                              reads 1
write one to clear an IRQ_STATUS bit and      the bit stays set
an event that sets it
two errors raised                             both are counted, the lower code is
                                              logged, and of equal codes the read
                                              burst's
key write and CMD INIT                        the key is stored first and counts for
                                              the INIT
key write and the write taking effect with    the key is cleared with the others
CMD ZEROIZE
key write or configuration write and the      the write is refused (key) or ignored
end of a zeroize                              (configuration), because STATE did
                                              not read OFF before the cycle
counter at its saturation value and an        the counter stays at 0xFFFFFFFF
increment
============================================  ======================================

7 Memory Master Port
====================

7.1 Transactions
----------------

Every memory transaction is an INCR burst of 16-byte beats (size 4). The
transactions are listed in the following table.

==============  =====  ===============================  ===========================
Transaction     len    Address                          Write strobes
==============  =====  ===============================  ===========================
data line       3      DATA_BASE + 64 i                 all
MAC of line i   0      META_BASE + 8 i rounded down     bytes 0 to 7 for even i,
                       to 16                            8 to 15 for odd i
node            3      NODE_BASE(m) + 64 j              all, byte 63 written 0
==============  =====  ===============================  ===========================

A MAC read uses only the 8 bytes of its line, and the other half of the beat
is ignored. The IDs are {kind[1:0], index[5:0]}: kind 0 for the data line of
request entry index, kind 1 for the MAC of request entry index, and kind 2 for
a node of tree slot index. No two outstanding reads share an ID, and no two
outstanding writes share an ID, so the memory may complete transactions of
different IDs in any order, and R beats of different IDs may interleave.

7.2 Rules
---------

The memory port keeps these rules at all times:

- A transaction covers the bytes it writes or, for a read, the bytes it uses.
  No transaction is issued to a byte that an outstanding transaction also
  covers when either of the two is a write. A transaction is outstanding from
  its address handshake until its last R beat or its B.
- W beats are sent in the order of their AWs. The beats of a write are
  offered from the second cycle after its AW is first offered and never wait
  for ``mem_awready``, so the memory can wait for ``mem_wvalid`` before it
  asserts ``mem_awready`` and can take W beats before their AW.
  ``mem_awvalid`` never waits for ``mem_wready`` of its own write.
- ``mem_bready`` is high in every cycle once the ready outputs have risen
  after reset.
- Every read is issued with its landing place reserved. ``mem_rready`` can be
  low only while a data beat waits for its tweak, and an R beat offered on the
  port is accepted within 64 cycles.
- Any response other than OKAY is an error (MEM_READ or MEM_WRITE).
- OFF, LOCKED and zeroize issue no transaction, except the W beats that an
  offered AW still owes. W beats not yet offered when a zeroize or a lock
  begins are sent with ``wstrb`` zero.

8 Errors
========

8.1 Error codes
---------------

The error codes are listed in the following table with their index and their
effect. ERR_INDEX and ERR_LEVEL are those of the log (section 9).

=====  =========  ==================================  ==============  ===========================
Code   Name       Cause                               Index           Effect
=====  =========  ==================================  ==============  ===========================
1      DATA_MAC   a line's MAC check failed           line            SLVERR on the read or
                                                                      partial write, lock if
                                                                      LOCK_ON_FAIL
2      NODE_MAC   a fetched node's MAC check failed   node            SLVERR on every request
                                                                      that needed it, lock if
                                                                      LOCK_ON_FAIL
3      COUNTER    write to a line at CTR_MAX          line            SLVERR, no change
4      PARENT     write-back with its parent counter  node written    lock
                  at CTR_MAX                          back
5      MEM_READ   memory error on a read              line or node    SLVERR on every request
                                                                      that needed it
6      MEM_WRITE  memory error on a write             line or node    lock
7      BURST      burst not valid (section 3.1)       line of A       SLVERR, no change
8      STATE      burst outside READY and FLUSH       0               SLVERR, no change
9      KEY        key write outside OFF, or INIT      0               key dropped or INIT
                  refused (section 5.3)                               refused, no change
=====  =========  ==================================  ==============  ===========================

The errors of requests are raised per request, when its response is sent, so
every request answered SLVERR for codes 1, 2, 3, 5, 7 or 8 raises one error.
Several requests that need one failed node each raise NODE_MAC, or MEM_READ
for a memory error on the fetch. A request meets at most one error: a memory
error on its line or MAC read is MEM_READ even when the MAC would fail too.
Codes 4 and 6 are raised once per failed write-back or memory write, and code
9 once per key write or INIT. A burst answered DECERR increments
DECERR_COUNT only. Requests answered SLVERR because of a lock or a zeroize
raise no error.

The count of an error, IRQ_STATUS.ERROR and, when the error is logged,
ERR_CODE, ERR_INDEX and ERR_LEVEL change no later than 3 cycles after the
response handshake of its request (the last R beat or the B), when no other
error falls due in the same cycles. A register read served from 4 cycles
after that handshake on then sees them. Errors that fall due in one cycle are
taken one per cycle, and each waits one cycle more for every error taken
before it. A KEY error is
seen by reads served from 2 cycles after the key write's handshake, or after
the cycle in which the refused INIT takes effect.

8.2 Log and counters
--------------------

Every error increments ERR_COUNT of its code and sets IRQ_STATUS.ERROR. The
first error since reset or the last ERR_CLEAR is logged in ERR_CODE,
ERR_INDEX and ERR_LEVEL, and later ones leave the log. ERR_CLEAR clears the
log, the nine ERR_COUNT registers and DECERR_COUNT. A zeroize and an INIT
leave the log and the error counters.

9 Registers
===========

9.1 Access
----------

The registers are 32 bits wide at 12-bit byte addresses, on the same register
port as the other blocks. Address bits [1:0] are ignored, ``wstrb`` is
ignored, and every access completes with OKAY. A write needs its address and
data, in either order or in the same cycle, and takes effect in the cycle
after both have been taken. The write address and write data channels each
take at most one transfer every two cycles. The read channel takes a read in
every cycle in which the read data channel is free, and its data is valid in
the next cycle. Unmapped offsets read 0 and ignore writes.

9.2 Register map
----------------

The registers are listed in the following table. Fields not named read 0.

==============  ================  ======  =======  ==========================================
Offset          Name              Access  Reset    Fields
==============  ================  ======  =======  ==========================================
0x000           ID                RO      fixed    0x4D450100
0x004           BUILD             RO      build    [7:0] MAX_LINES_LOG, [15:8] REQ_DEPTH,
                                                   [23:16] META_ENTRIES, [31:24] WALKS
0x008           ZEROIZE_BOUND     RO      build    [15:0] ZEROIZE_CYCLES
0x010           DATA_BASE_LO      RW      0        [31:12] DATA_BASE bits 31:12
0x014           DATA_BASE_HI      RW      0        [7:0] DATA_BASE bits 39:32
0x018           META_BASE_LO      RW      0        [31:12] META_BASE bits 31:12
0x01C           META_BASE_HI      RW      0        [7:0] META_BASE bits 39:32
0x020           LINES_LOG         RW      9        [4:0] LINES_LOG
0x024           LOCK_ON_FAIL      RW      0        [0] lock on a MAC error
0x030           CMD               WO      0        [0] INIT, [1] FLUSH, [2] ZEROIZE,
                                                   [3] ERR_CLEAR; reads 0
0x034           STATE             RO      0        [2:0] state, [3] zeroize in progress,
                                                   [4] K1, [5] K2, [6] K3, [7] nonce loaded,
                                                   [8] 256-bit keys in use
0x040           ERR_CODE          RO      0        [3:0] code of the logged error
0x044           ERR_INDEX         RO      0        [31:0] index of the logged error
0x048           ERR_LEVEL         RO      0        [3:0] node level, [4] node index
0x050 + 4(c-1)  ERR_COUNT_c       RO      0        errors of code c (c from 1 to 9),
                                                   saturating
0x074           DECERR_COUNT      RO      0        bursts answered DECERR, saturating
0x080           CNT_READS         RO      0        read bursts answered, wrapping
0x084           CNT_WRITES        RO      0        write bursts answered, wrapping
0x088           CNT_WALKS         RO      0        tree walks started, wrapping
0x08C           CNT_WRITEBACKS    RO      0        node write-backs issued, wrapping
0x090           CNT_HITS          RO      0        lookups that hit the cache, wrapping
0x0A0           IRQ_ENABLE        RW      0        [4:0] as IRQ_STATUS
0x0A4           IRQ_STATUS        RW1C    0        [0] ERROR, [1] INIT_DONE,
                                                   [2] FLUSH_DONE, [3] ZEROIZE_DONE,
                                                   [4] LOCKED
==============  ================  ======  =======  ==========================================

The BUILD value is 0x0440201B at the default build and 0x0210080C at the
minimum build. The ZEROIZE_BOUND value is 192 and 96.

9.3 Fields
----------

The configuration registers (0x010 to 0x024) take a write only while STATE
reads OFF, and ignore it otherwise. LINES_LOG stores any 5-bit value, and
INIT checks it. STATE[8] is the key size fixed by the last accepted INIT, and
is 0 after reset and zeroize. STATE[3] is set from the cycle a ZEROIZE takes
effect until STATE[2:0] reads OFF, and STATE[2:0] keeps the state held at the
command until then.

ERR_INDEX holds a line index or a node index j by the Index column of section
8.1, and ERR_LEVEL[4] is 1 when it is a node index, with the node level in
ERR_LEVEL[3:0]. For a line, ERR_LEVEL is 0.

CNT_READS counts a read burst when its last R beat is taken, and CNT_WRITES a
write burst when its B is taken, whatever their response. CNT_WALKS,
CNT_WRITEBACKS and CNT_HITS count tree events, and their values depend on
timing.

IRQ_STATUS.ERROR is set by every error of section 8.1. INIT_DONE is set when
INIT ends in READY, FLUSH_DONE when FLUSH ends in READY, ZEROIZE_DONE when the
zeroize bound of section 10 is met, and LOCKED when the block enters LOCKED.
``irq`` is high while any bit of IRQ_STATUS is set together with its bit of
IRQ_ENABLE.

10 Zeroize
==========

A write of CMD with ZEROIZE starts a zeroize in every state. Within
ZEROIZE_CYCLES from the cycle that write takes effect, the block clears the
keys, the round keys, KM and the powers of H, every tweak and pad in its
pipelines, the root counters, the metadata cache and the plaintext of both
line buffers, and sets IRQ_STATUS.ZEROIZE_DONE. STATE reads OFF once the
memory responses still due have also arrived. Zeroize is started only by CMD.
Each port behaves as listed in the following table from the cycle after the
write takes effect until STATE reads OFF. The registers show the zeroize
from the cycle the write takes effect.

=============  =================================================================
Port           Behaviour during a zeroize
=============  =================================================================
host           every burst already accepted and every burst accepted during the
               zeroize is answered with SLVERR and zero data, with no error.
               R beats sent from the cycle after the write takes effect are
               SLVERR, also within a burst that began before. W beats are
               taken.
register       served as usual, STATE[3] reads 1
key            writes are accepted, dropped and log KEY
memory         no new transaction after the cycle that follows the write's
               effect (an address loaded in the cycle the write takes effect
               is offered in the next). An address already offered stays
               offered until it is taken. The W beats that offered AWs still
               owe are sent with ``wstrb`` zero. Every R beat and B still due
               is accepted and dropped, and logs no error.
=============  =================================================================

After the zeroize the keys are not loaded, so INIT needs all three keys and a
new nonce. The memory image of the region cannot be used again.

11 Reset
========

There is one clock domain, so a reset resets the whole block. A reset drops
every request, walk and write-back, clears the keys, the root counters and the
loaded marks, and sets every register to its reset value, so the block is OFF.
While ``rst_n`` is low no port accepts a transfer. Each port behaves as listed
in the following table.

=========  ====================================================================
Port       During and after reset
=========  ====================================================================
host       ``host_awready``, ``host_wready``, ``host_arready``,
           ``host_bvalid`` and ``host_rvalid`` are low in reset. Bursts in
           flight are dropped without a response.
register   the AXI4-Lite readies and valids are low in reset, and a write in
           flight is lost
key        ``key_ready`` is low in reset, and the loaded keys are lost
memory     every valid and ready is low in reset, and transactions in flight
           are abandoned. The memory must be reset with the block, as AXI
           requires, and the image is then unusable until a new INIT.
interrupt  ``irq`` is low in reset and after it, since IRQ_STATUS resets to 0
=========  ====================================================================

The ready outputs of the host, register and key ports rise within 2 cycles of
the release, and ``mem_bready`` rises with them. A transfer offered in the
first cycle after the release waits for them and is then served as usual: a
host burst is answered SLVERR and logs STATE, because the block is OFF.

12 Targets
==========

The targets of the block are listed in the following table. ``make test``
measures them on the default build against the testbench memory model with a
fixed latency of 64 cycles and one beat per cycle on each channel, and
reports each figure beside its target.

===========================================================  ===========================
Target                                                       Figure
===========================================================  ===========================
clock, ASAP7 slow corner                                     480 MHz
sequential 64-byte reads, metadata cached                    at least 10 bytes per cycle
sequential full-line writes                                  at least 8 bytes per cycle
a read stream and a write stream together                    at least 12 bytes per cycle
read latency, node cached, AES-256, AR to first R beat       at most the memory latency
                                                             + 48 cycles
===========================================================  ===========================

Each rate is counted as host bytes per cycle over one run of requests, from
the first address handshake of the run (AR or AW) to its last response (last
R beat or B), both cycles included. The runs are listed in the following
table.

============================  ==================================================
Rate                          Run
============================  ==================================================
sequential 64-byte reads      1,024 reads, four passes over 256 lines of a
                              region of 2^12 lines, AES-256. Every line is
                              written and read before the run, so the metadata
                              is cached.
sequential full-line writes   2,048 writes of lines 0 to 2,047 of a region of
                              2^13 lines, started after INIT with nothing
                              cached, so node fetches and write-backs fall in
                              the run. AES-128 and AES-256 are run apart.
a read and a write stream     1,024 reads of 128 lines alternating with 1,024
together                      writes of another 128 lines, AES-256. Every line
                              is written before the run, so the metadata is
                              cached.
random reads                  4,096 reads of random lines of a region of 2^15
                              lines (64 times the 512 lines that the cache
                              reaches), every line written before the run,
                              AES-256
============================  ==================================================

The read latency is counted from the AR handshake to the first R beat of each
of 32 single-line reads, each offered alone with its node cached, and the
worst one is reported. The INIT rate is counted as cycles per node written,
from the cycle the INIT command takes effect to the first STATE read that
returns READY, over a region of 2^15 lines (4,680 nodes). The random reads and
the INIT rate are reported without a target.
