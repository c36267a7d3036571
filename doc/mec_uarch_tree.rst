Tree Unit
=========

Design
------

The tree unit ``ade_mec_tree`` holds the metadata cache, runs the walks that
fetch and check missing nodes, writes evicted and flushed nodes back, and
holds the root counters. Every operation on the cache passes one operation
pipeline, so the tag flops and the node RAM see at most one change of each
kind per cycle, and the ordering rules of the cache reduce to the order of
operations in that pipeline. The submodules are listed in the following
table.

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
ade_mec_tree               operation arbiter, pad job register, error gating, zeroize
                           acknowledge
ade_mec_tree_pipe          operation pipeline, node RAM, forwarding, counter increment,
                           results
ade_mec_tree_tags          per-entry tags and flags, tag compare, allocation and
                           eviction, victim and flush search
ade_mec_tree_walk          walk table, in-fetch tags, node reads, pads, node check
ade_mec_tree_park          lookups waiting on a walk, replays and failure results
ade_mec_tree_wb            write-back slots, root counters, signing, node writes
ade_mec_tree_init          level bases, init engine, flush engine
ade_mec_tree_pkg           operation, claim and miss types
=========================  ==============================================================

Metadata cache
--------------

The cache has META_ENTRIES entries. The tag of an entry is its level and node
index. Valid, reserved (taken by a fetch in flight), dirty, the pin count, the
child count, the parent entry and a top flag (the parent counter is a root
counter) sit in flops. The eight counters of each node sit in one RAM word of
448 bits behind ``ade_ram_1r1w``. The node MAC is not stored, because a node is
signed anew whenever it is written back.

The parent entry is recorded when a node is inserted. A cached node keeps its
parent cached, because the parent's child count stays above zero, so the
record holds as long as the child is cached and an eviction needs no tag
compare to find the parent.

Operation pipeline
------------------

The pipeline takes one operation per cycle from a round-robin arbiter over
the walks, the parked lookups, the write-back slots, the flush engine and the
request port, so parent increments, walks and lookups all make progress.
``req_tree_lookup_ready`` is the arbiter's answer for the request port as if
it were requesting, so it depends on registered state only. The stages are
listed in the following table.

=====  =====================================================================
Stage  Work
=====  =====================================================================
C0     Tag compare over every valid entry and every in-fetch tag. Pin on a
       hit or a named entry. Allocation, eviction and flush checks, slot
       claim.
C1     RAM read. Misses and compare results go to the walks. Forwarding
       selects for C2.
C2     RAM data, or the words of the write in C4 or of the write of the
       previous cycle when they name the entry, the newer first.
C3     The words of the write now in C4 when it names the entry. Counter
       select, increment and limit check. Copy into a write-back slot.
C4     RAM write, dirty bit, unpin, child counts and insert. Results.
=====  =====================================================================

The RAM is written as whole 448-bit words, so an update reads the node,
replaces one counter and writes the node back, and forwarding works on whole
words. Every operation that carries words (a lookup hit, a parent increment,
a parent counter read, a copy and an insert) is a forwarding source, whether
or not it writes, because its words are the entry's newest. A lookup hit
returns its result 5 cycles after its handshake.

The operations are listed in the following table.

=========  ===================  =============================================
Operation  Source               Effect
=========  ===================  =============================================
LOOKUP     request port, park   level-0 compare, and on a hit a read (with
                                incr, an increment) of the line counter
FAIL       park                 failure result of a lookup whose walk failed
WALK       walk                 compare of an ancestor on the way up
FIND       walk                 compare of the next node on the way down, a
                                miss setting the walk's in-fetch tag
ALLOC      walk                 take a free entry, or evict the victim
READ       walk                 read the parent counter of a fetch
INSERT     walk                 write a checked node into its entry
UNPIN      walk                 release a pin held by a walk
PARENT     write-back slot      increment the parent counter of a written
                                back node
FLUSH      flush engine         copy a dirty entry into a slot, mark it clean
=========  ===================  =============================================

A line counter at CTR_MAX is not incremented. The lookup returns
TREE_COUNTER and leaves the node unchanged.

Pins and child counts
---------------------

A pin counts a reason for an entry to stay. LOOKUP (read or increment) and
PARENT pin their entry in C0 and unpin it in C4, where the RAM write and the
dirty bit land, so an entry with an update in flight is never a victim. A
walk holds one pin on the deepest node it has reached: taken by a compare
hit or set by the insert, moved down by the next insert, and released by an
UNPIN when the walk ends. Pins rise in C0 and fall in C4 only.

The child count of an entry counts its cached children and its children in a
write-back slot whose parent increment has not yet been written. An insert
raises it in C4, a clean eviction lowers it in C0, and the PARENT operation
of an eviction lowers it in C4 with the incremented counter. An entry is a
victim only when it is valid, unpinned and childless and, when dirty, a
write-back slot is free. A free entry is taken first. Otherwise the victim
is the first such entry at or after a round-robin pointer. The candidate is
searched every cycle into a register and checked again in C0, where no other
operation runs in that cycle.

Walks
-----

A LOOKUP that misses, or finds its level-0 node in fetch, joins the walk whose
target is that node, or takes an idle walk, or is parked until a walk is
idle. A failed or ending walk takes no new lookups. The walk states are
listed in the following table.

=======  ====================================================================
State    Work
=======  ====================================================================
UP       WALK compare of the ancestor at level m, from level 1 upward. A hit
         pins the ancestor. A miss of the top node takes the root counter.
DOWN     FIND compare of the next node. A hit (fetched meanwhile by another
         walk) moves the pin down. A miss sets the in-fetch tag.
WAIT     The node is in fetch by another walk. Compare again when its
         in-fetch tag clears.
HOLD     Wait while the node is in the write-back table.
ALLOC    Take an entry for the fetch, reserved until the insert.
FETCH    Node read, READ of the parent counter, pad job on the read lane,
         four beats into the walk's staging buffer and tag compare.
INSERT   INSERT operation. The in-fetch tag clears as the entry becomes
         valid.
DONE     The parked lookups replay through the pipeline and hit the pinned
         level-0 node.
FAIL     The parked lookups get TREE_NODE_MAC or TREE_MEM_READ with the
         level.
RELEASE  UNPIN of the walk's pin, then idle.
=======  ====================================================================

A compare takes two cycles from request to result, so a walk looks up one
level every two cycles. Because the in-fetch tags take part in every compare
and a FIND miss sets the tag at the end of the cycle of its compare, two
walks never fetch the same node, and a node is never cached twice. A walk
that waits (WAIT, HOLD) holds no entry.

The fetch waits for every beat and the tag, even after an error beat, so the
MAC context of its slot is complete before the slot is used again. Walk w
reads with memory ID slot w and MAC context {1, w}. Node bytes 0 to 55 are
kept, and bytes 56 to 62 are compared with bits 55:0 of ``mac_tree_rd_tag``.
A failed fetch frees its entry and leaves the node uncached.

Write-back
----------

The write-back table has WB_DEPTH slots of a node tag, its address, 448 bits
of counters and the MAC. A slot is claimed in C0 by the eviction of a dirty
entry or by a FLUSH, or by the init engine. The slot states are listed in the
following table.

=======  ====================================================================
State    Work
=======  ====================================================================
FILL     Wait for the copy from C3 and the new parent counter (a PARENT
         operation, or the root counter incremented in place).
SIGN     Pad job on the write lane and four blocks on
         ``tree_mac_wr_block``, then wait for ``mac_tree_wr_tag``.
SEND     Write command with a free write ID. The beats follow in command
         order.
WAIT     Wait for the B of a write-back. The node's tag stays in the table
         until then.
DRAIN    Wait for the beats of an init write, then free the slot.
STUCK    The parent counter was at CTR_MAX.
=======  ====================================================================

A parent counter at CTR_MAX is not incremented. The slot raises PARENT and
stays until a zeroize. Slot s signs with MAC context {1, s}. A node write
takes the first free of the 2^SLOT_W write IDs (the ``slot`` field of
``tree_mem_wcmd``) and holds it until its B, which the ID leads back to its
slot. A B with an error raises MEM_WRITE with the node of its ID. The tree unit raises only
these two errors on ``tree_ctl_err``. A fetch failure reaches the request unit
as the status and level of each failed lookup's result, and the request unit
raises it per request.

Init and flush
--------------

The level bases are computed from the configuration in registers. Level m
starts at META_BASE + 8N plus 2^(LINES_LOG + 6 - 3m) times 1 + 8 + ... +
8^(m-1), a pattern of ones every third bit, so a shift and an add give it.
The init engine clears the cache, the walks and the root counters, then
claims one slot per node, level 0 first, with zero counters and parent
counter zero. ``tree_ctl_init_done`` pulses when every slot is free and
every write ID has had its B.

An init slot is held from its claim through its pad and tag until its beats
have left, about 45 cycles with an AES-256 pad, and a write ID from the
command to the B. With a memory of 64 cycles, every channel ready and a tag
36 cycles after its pad job, the testbench measures 8.7 cycles per node at
the default build (8 write IDs) and 17.4 at the minimum build (4 write IDs),
with the first node write 54 cycles after ``ctl_tree_init_start``. One node
every 4 cycles needs about 18 write IDs and 12 write-lane MAC contexts in
flight.

The flush engine waits for ``req_tree_idle``, idle walks, an empty park, an
empty pipeline and free slots. For each level from 0 upward it issues FLUSH
for every dirty entry of that level, one at a time, then waits until no slot
is still waiting for its parent counter, so the parents are dirty before
their level is searched. ``tree_ctl_flush_done`` pulses when every slot is
free after the top level.

LOCKED and zeroize
------------------

In LOCKED and during a zeroize the unit issues no node read or node write
command, and raises no error. Beats owed by an accepted write command are
still sent. While ``ctl_zeroize`` is high the walks, the parked lookups, the
pipeline, the cache flags, the root counters and the slots are held clear,
except that a slot whose beats are owed keeps them until they have left.
``tree_ctl_zeroized`` rises in the second cycle of the zeroize. The node RAM
is not cleared, because no entry is then valid.

Events
------

``tree_ctl_walk`` pulses when a miss takes an idle walk, ``tree_ctl_hit`` when
a lookup from the request port hits (replays are not counted), and
``tree_ctl_writeback`` when the write command of an eviction or a flush is
taken (init writes are not counted).

Checker
-------

The checker ``ade_mec_tree_chk`` is bound into ``ade_mec_tree`` and reads the
cache flags and the slots by their hierarchical names. Its assertions are
listed in the following table.

===========================  =================================================
Assertion                    Rule
===========================  =================================================
a_job_hold, a_block_hold,    valid held until ready and payload stable on the
a_rcmd_hold, a_wcmd_hold,    pad job, MAC block, node read, node write and
a_wbeat_hold                 beat outputs (commands outside LOCKED and
                             zeroize)
a_no_memory_in_locked        no node command valid in LOCKED or zeroize
a_lookup_once,               no lookup on a tag with a result due, and no
a_result_once                result for a tag without one
a_unique_tags                no two valid entries share a tag
a_unique_fetch               no valid entry and no two walks share an
                             in-fetch tag
a_inclusive                  the parent entry of every valid entry below the
                             top is valid and holds the parent's tag
a_child_counts               every child count equals its valid children
                             plus its slots waiting for the parent increment
a_pin_child_bounds           no pin count reaches 15 and no child count
                             exceeds 8
a_unique_writebacks          no two busy slots hold one node
a_evict_free                 a victim is valid, unpinned and childless
a_no_fetch_in_writeback      a node read never names a node in the
                             write-back table
a_write_id_free,             a write command takes a free write ID, and a
a_write_response_due         B answers a write ID in use
===========================  =================================================

Testbench
---------

The unit testbench (``dv/mec/unit/tree``) drives ``ade_mec_tree`` alone in
Verilator. It plays the request unit, the XTS and MAC units (node tags by
OpenSSL GCM from the J0 of each pad job and the blocks the unit sent or the
memory returned), the memory port (a node image with random latency,
completion order, beat interleaving, backpressure and error injection) and
the control unit. Its own model of the tree holds every line counter and
every parent counter. Each result, each pad job's counter and every node
written is checked against the model, and after each flush every node of the
image is checked against the model's counters and its MAC. A fetch is
expected to fail exactly when the memory returned an error beat or the node
in memory differs from the last node written in bytes 0 to 62. The tests are
listed in the following table.

===========================  =================================================
Test                         Case
===========================  =================================================
tree_init_image              INIT at 2, 4 and 8 roots, every node once, and
                             the init rate with a 64-cycle memory
tree_hits                    sequential lookups that fit the cache
tree_forwarding              back-to-back increments of the lines of a node
tree_shared_parent_fetch     lines 0, 8, 16, ... right after INIT, writes,
                             flush and image check
tree_forwarding_gap          increments of one line with gaps of zero, one
                             and two cycles, then a read and a flush
tree_fetch_after_writeback   a node evicted dirty and needed again at once
tree_parent_kept             thrash with every level-0 node dirty
tree_evict_pinned            a write stream on one node while walks evict
tree_thrash                  random lines over a region far larger than the
                             cache
tree_roots                   regions of 2, 3 and 3 levels with 8, 2 and 4
                             roots, whose top nodes are written back often
tree_sequential_writes       a sequential write stream with a walk on every
                             eighth line
tree_backpressure            tight handshakes and memory latency up to 300
tree_node_mac                flipped bytes in nodes of every level, byte 63
                             included
tree_mem_read                error beats on node reads at every level
tree_counter_limit           a line counter one below CTR_MAX
tree_parent_limit            a parent counter at CTR_MAX, PARENT, zeroize
tree_mem_write               a node write answered with an error, zeroize
tree_zeroize                 zeroize in the middle of traffic, then a new
                             region
===========================  =================================================
