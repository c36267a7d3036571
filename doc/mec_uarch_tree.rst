Tree Unit
=========

Design
------

The tree unit ``ade_mec_tree`` holds the metadata cache, runs the walks that
fetch and check missing nodes, writes evicted and flushed nodes back, and
holds the root counters. Every operation on the cache passes one operation
pipeline, so the tag flops and the node RAM see one change of each kind per
cycle, and the ordering rules of the cache reduce to the order of operations
in that pipeline. The unit is split into the submodules listed in the
following table.

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
ade_mec_tree               operation arbiter, pad job and error outputs, event pulses
ade_mec_tree_pipe          operation pipeline, node RAM, forwarding, counter increment
ade_mec_tree_tags          per-entry tags and flags, tag compare, victim search
ade_mec_tree_walk          walk table, in-fetch tags, node fetch and check
ade_mec_tree_park          lookups waiting for a walk, replays and failure results
ade_mec_tree_wb            write-back slots, signing, node writes, root counters
ade_mec_tree_init          level bases, init engine, flush engine
ade_mec_tree_pkg           operation and slot types
=========================  ==============================================================

Metadata cache
--------------

The cache has META_ENTRIES entries. The tag of an entry is its level and
node index. Valid, reserved (taken by a fetch in flight), dirty, the pin
count, the child count, the parent entry and a top flag (parent is a root
counter) sit in flops. The eight counters of each node sit in one RAM of
META_ENTRIES words of 448 bits behind ``ade_ram_1r1w``. The node MAC is not
stored, because a cached node is only written back after it has been signed
anew.

The parent entry is recorded when a node is inserted. A cached node keeps its
parent cached (the parent has a child count above zero), so the record holds
as long as the child is cached, and no tag compare is needed to find the
parent at eviction.

Operation pipeline
------------------

The pipeline takes one operation per cycle from a round-robin arbiter over
the walks, the write-back slots, the flush engine, the parked lookups and the
request port, so no source can hold the others off. ``req_tree_lookup_ready``
is the arbiter's grant to the request port, which depends on registered state
only. The stages are listed in the following table.

=====  =====================================================================
Stage  Work
=====  =====================================================================
C0     tag compare over every valid entry and every in-fetch tag; pin on a
       hit or a named entry; allocation, eviction and flush checks
C1     RAM read; miss hand-over to the walks; compare results to the walks
C2     RAM data, forwarded from the two writes ahead of it
C3     forwarding from the write one ahead; counter select, increment and
       limit check; copy to a write-back slot
C4     RAM write and dirty bit, unpin, child counts, insert; results
=====  =====================================================================

The RAM is written as whole 448-bit words, so an update reads the node,
replaces one counter and writes the node. An operation in C2 takes the word
of the write in C4 or of the write of the previous cycle when it names the
same entry, the newer first, and in C3 it takes the word of the write now in
C4. The selects are compared one stage early and registered. A sequential
write stream therefore updates one node once per cycle without a lost
increment.

The operations are listed in the following table.

=========  ===================  =============================================
Operation  Source               Effect
=========  ===================  =============================================
LOOKUP     request port, park   level-0 compare; on a hit read and, with
                                incr, increment the line counter; result
FAIL       park                 failure result and error of a lookup whose
                                walk failed
WALK       walk                 compare of an ancestor on the way up
FIND       walk                 compare of the next node on the way down; a
                                miss sets the walk's in-fetch tag
ALLOC      walk                 take a free entry, or evict the victim
READ       walk                 read the parent counter of a fetch
INSERT     walk                 write a checked node into its entry
UNPIN      walk                 release a pin held by a walk
PARENT     write-back slot      increment the parent counter of a written
                                back node
FLUSH      flush engine         copy a dirty entry into a slot, mark it clean
=========  ===================  =============================================

Pins and child counts
---------------------

A pin counts a reason for an entry to stay. LOOKUP and PARENT pin their entry
in C0 and unpin it in C4, where the RAM write and the dirty bit land, so an
entry with an update in flight is never a victim. A walk holds one pin on the
deepest node it has reached: taken by the compare hit or by the insert, moved
down by the next insert, and released by an UNPIN when the walk ends. Pins
change in C0 (up) and C4 (down) only.

The child count of an entry counts its cached children and its children in a
write-back slot whose parent increment has not yet been written. An insert
raises it in C4, a clean eviction lowers it in C0, and the PARENT operation
of an eviction lowers it in C4 together with the incremented counter. An
entry is a victim only when it is valid, unpinned and childless, and, when
it is dirty, a write-back slot is free. The victim is the first such entry at
or after a round-robin pointer; a free entry is taken first. The candidate is
searched every cycle into a register and checked again in C0, where no other
compare takes place in that cycle.

Walks
-----

A LOOKUP that misses, or finds its level-0 node in fetch, joins the walk whose
target is that node, or takes an idle walk, or is parked until a walk is
idle. A walk in failure takes no new lookups. The walk states are listed in
the following table.

=======  ====================================================================
State    Work
=======  ====================================================================
UP       WALK compare of the ancestor at level m, from level 1 upward; a hit
         pins the ancestor; a miss of the top node uses the root counter
DOWN     FIND compare of the next node; a hit (fetched meanwhile by another
         walk) moves the pin down, a miss sets the in-fetch tag
WAIT     the node is in fetch by another walk; compare again when its in-fetch
         tag clears
ALLOC    take an entry for the fetch (reserved until the insert)
HOLD     wait while the node is in the write-back table
FETCH    node read, READ of the parent counter, pad job on the read lane,
         four beats into the walk's staging buffer, tag compare
INSERT   INSERT operation; the in-fetch tag clears as the entry becomes valid
DONE     the parked lookups replay through the pipeline; then UNPIN
FAIL     failure results to the parked lookups; then UNPIN and free entry
=======  ====================================================================

A compare takes two cycles from request to result, so a walk looks up one
level every two cycles. Because the in-fetch tags are part of every compare
and a FIND miss sets the tag in the cycle of the compare, two walks never
fetch the same node, and a node is never cached twice.

The fetch waits for every beat and the tag, even after an error beat, so the
MAC context of its slot is complete before the slot is used again. The read
uses memory ID slot w for walk w. The node bytes 0 to 55 are kept, and bytes
56 to 62 are compared with bits 55:0 of ``mac_tree_rd_tag``.

Write-back
----------

The write-back table has WB_DEPTH slots of a node tag, its address, 448 bits of
counters and the tag. A slot is claimed in C0 by an eviction of a dirty entry
or by a FLUSH, and by the init engine. The slot states are listed in the
following table.

=======  ====================================================================
State    Work
=======  ====================================================================
FILL     wait for the copy from C3 and the new parent counter (PARENT
         operation, or the root counter incremented in place)
SIGN     pad job on the write lane, four blocks on ``tree_mac_wr_block``,
         wait for ``mac_tree_wr_tag``
SEND     write command; the beats follow in command order
WAIT     wait for the B; the node's address stays in the table until then
=======  ====================================================================

A parent counter at CTR_MAX is not incremented. The slot raises PARENT and
stays until a zeroize. A B with an error raises MEM_WRITE. The memory ID of a
node write is slot s.

Init and flush
--------------

The level bases are computed from the configuration in two registered steps.
Level m starts at META_BASE + 8N plus 64 times the nodes of the levels below,
which is a constant bit pattern shifted by LINES_LOG, so no divide or
multiply is needed. The init engine clears the cache and the root counters,
then claims one slot per node, level 0 first, with zero counters and parent
counter zero. ``tree_ctl_init_done`` pulses when the last slot is free.

The flush engine waits for ``req_tree_idle``, for every walk to be idle and
every slot to be free. For each level from 0 upward it issues FLUSH for every
dirty entry of that level, then waits until every slot has its parent
counter, so the parents are dirty before their level is flushed.
``tree_ctl_flush_done`` pulses when every slot is free after the top level.

LOCKED and zeroize
------------------

In LOCKED the unit issues no node read or node write command and raises no
error. Beats owed by an accepted write command are still sent. While
``ctl_zeroize`` is high the walks, the parked lookups, the slots (but for
owed beats), the pipeline, the cache flags and the root counters are held
clear, and ``tree_ctl_zeroized`` follows one cycle later. The node RAM is
not cleared, because no entry is valid.

Checker
-------

The checker ``ade_mec_tree_chk`` holds the assertions listed in the following
table.

==========================  =================================================
Assertion                   Rule
==========================  =================================================
handshakes                  valid held until ready and payload stable on the
                            pad job, MAC block, node read, node write and
                            beat outputs, outside LOCKED and zeroize
unique tags                 no two valid entries and no in-fetch tag share a
                            tag
inclusive                   the parent entry of every valid entry below the
                            top is valid and holds the parent's tag
child counts                every child count equals its valid children plus
                            its slots waiting for the parent increment
eviction                    a victim is valid, unpinned and childless
no fetch in write-back      a node read never names a node in the
                            write-back table
one result per lookup       no lookup on a tag with a result due, and no
                            result for a tag without one
pin and child bounds        no pin or child count wraps
==========================  =================================================
