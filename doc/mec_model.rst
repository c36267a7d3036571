=================================================
Memory-Encryption Controller Protocol Models
=================================================

1 Design
========

Two Murphi models check the ordering and replay rules of the memory-encryption
controller before the RTL of its request unit (ade_mec_req) and tree unit
(ade_mec_tree) is written. The counter model (model/mec_ctr.m) follows the
tree unit's lookup and counter update pipeline cycle by cycle. The message
model (model/mec_msg.m) follows the requests, walks, evictions, write-backs
and memory traffic as messages, with the counter updates taken as single
steps. Both are checked with rumur by ``make model``, which runs outside CI.

Every counter in both models is exact. A run takes a fixed budget of line
writes, so no counter can pass the budget and none wraps. Node contents are
reduced to their two counters, and a MAC to the pair of what it signs, so a
MAC check fails exactly when the stored pair differs from the content and
counter at hand.

2 Counter Model
===============

The counter model holds eight lines of a tree of arity two: level-0 nodes 0
to 3, level-1 nodes 4 and 5, and two root counters. Its contents are listed
in the following table.

==================  ==========================================================
Part                Contents
==================  ==========================================================
Metadata cache      3 entries with tag, valid, dirty, pin count, child count
                    and two counters
Pipeline            lookup (tag compare, pin), RAM read, increment, RAM write
                    (dirty bit, unpin), one stage per cycle
Forwarding          from the update in the write stage and from the update
                    written in the previous cycle
Lookups             line writes to lines 0, 1, 2 and 4, reads of line 0,
                    parent increments of write-backs, at most one per cycle
Walk                one walk, upward search, top-down fetch, victim choice,
                    wait on the write-back table
Write-back table    2 records: node copy, parent increment pending, signed,
                    sent, returned
Memory              node image with the parent counter each node was signed
                    under, writes and fetches completed in one step
Budget              3 line writes per run
==================  ==========================================================

The RAM read of the read stage sees the RAM as it was at the start of the
cycle, and the write of the write stage lands at the end of the cycle. A
write-back of a top-level node increments its root counter in one step, with
no pipeline pass. The victim is any valid, unpinned entry without cached
children, which covers the round-robin pointer.

The model leaves out lines 3, 5, 6 and 7 (never written), reads of lines other
than 0, a second walk, memory latency and order (the message model has them),
counter limits, errors, flush, init and reset.

3 Message Model
===============

The message model holds four lines of a two-level tree of arity two: level-0
nodes 0 and 1, level-1 node 2, and one root counter on chip. Its contents are
listed in the following table.

==================  ==========================================================
Part                Contents
==================  ==========================================================
Master              one master, reads and full-line writes to any line, at
                    most two requests from AR or AW until R or B
Request table       2 entries, issue in join order, same-line hazards against
                    the table and the write completion queue
Read                counter lookup, zero-counter reads without memory access,
                    data read and MAC read as separate messages, MAC compare,
                    release
Write               incremented counter at lookup, signing, data write and
                    MAC write as separate messages, entry freed as they leave
Write completion    2 records of line, value and counter until both memory
queue               writes return, then B
Metadata cache      2 entries with tag, valid, dirty, pin count, child count
                    and two counters, inclusive
Walks               2 walks, joining of a running walk, in-fetch address
                    rule, wait on the write-back table, node fetch as a
                    message, node MAC check
Write-back          2 buffer records: parent increment, then the child count
                    drop, signing with the new parent counter, node write as a
                    message
Memory              completes every outstanding message in any order, a write
                    takes effect at its response
Budget              2 line writes per run, the k-th write writing value k
==================  ==========================================================

The model leaves out partial writes (read-modify-write), the R and B order
across requests, host IDs, errors from memory or an attacker, counter limits,
init, flush, zeroize, reset and the lock state. The counter updates are single
steps, so the pipeline's timing is the counter model's job. With two entries
and three nodes, a level-1 node can never be evicted while one of its children
waits for its parent increment, so the child count rule of the write-back is
checked by the counter model only. With three entries every node fits and
nothing is evicted.

4 Properties
============

The properties are listed in the following table. A failed assertion inside a
rule, a state with no enabled transition that changes the state, and a failed
invariant or liveness property each end the run with an error.

==============================  ===========  ===========  ====================
Property                        Counter      Message      Kind
==============================  ===========  ===========  ====================
No lost increment (every        yes          by MAC and   assertion at the
update and read gives the                    IV checks    increment, invariant
exact counter)                                            on every copy
No data or node MAC check       node         data, node   assertion
fails without an attacker
No IV signed twice with         by exact     yes          assertion on a
different content               counters                  record of signed
                                                          (kind, index,
                                                          counter) and content
Read returns the last           no           yes          assertion at release
completed write or a
concurrent one
No memory request to bytes of   fetch only   yes          assertion at issue
an in-flight write
No eviction of a pinned entry   yes          by pins      assertion at eviction
or one with cached children
Pin counts exact                yes          no           invariant
Child counts exact (cached      yes          yes          invariant
children plus write-backs
awaiting their increment)
Parent of a pending write-back  yes          yes          invariant
stays cached
Cache inclusive, tags unique    yes          yes          invariant
Response in an unexpected       no           yes          error in the response
state                                                     rule
Quiescence reachable from       yes          yes          liveness, deadlock
every state                                               check
==============================  ===========  ===========  ====================

5 Results
=========

Both models finish with no error. The figures below were measured by
``make model`` with rumur 2025.02.02, the verifier compiled with
``cc -O2 -mcx16`` and run with one thread per hardware thread (8 on the
machine used). The results are listed in the following table.

========  ==========  ===========  =========  ===================
Model     States      Rules fired  Seconds    Limit
========  ==========  ===========  =========  ===================
mec_ctr   1,149,327   4,398,558    76         300 s
mec_msg   321,941     981,184      13         300 s
========  ==========  ===========  =========  ===================

The first counter model, with every line written, reads of every line and
counters modulo four, passed 11 million states without an error and was
stopped at five minutes. It was cut down to the form of section 2.

6 Decisions
===========

The plan is silent on the points below, and the models take the choice given.
The specification should state each one.

1. The counter RAM is read before the write of the same cycle lands.
   Forwarding therefore takes the update in the write stage and the update
   written in the previous cycle, of the same entry and counter, the newer
   one first.
2. A read lookup pins its entry from the tag hit until it leaves the pipeline,
   like an update, because its RAM read comes a cycle after the tag compare.
3. A write-back of a top-level node increments its root counter directly,
   outside the pipeline.
4. Parent increments and request lookups share the pipeline's input in any
   order. Quiescence stays reachable under any arbitration, but a fair one is
   needed for progress.
5. A child count counts the cached children and the write-backs whose parent
   increment has not been written yet.
6. A fetch takes its entry (and evicts its victim) only once its node is
   neither in fetch by another walk nor in the write-back table. A waiting walk
   holds no entry.
7. A walk hands the lookup to every request waiting on it when its level-0 node
   lands, before that node can be chosen as a victim. The RTL keeps the node
   pinned until the waiting requests have looked it up. The model does this in
   one step and did not check the alternative.
8. Any request to a line waits for a record of that line in the write
   completion queue, because every record there is a write.
9. The data MAC compare uses the MAC beat as memory returned it and the
   counter of the lookup.
10. A memory write takes effect at some point between its issue and its
    response. The ordering rule makes every such point equivalent, and the
    model applies it at the response.
11. INIT leaves every node signed with parent counter zero and zero counters,
    and every line with counter zero.
12. The two-entry cache of the message model is below the plan's progress rule
    (META_ENTRIES at least WALKS x LEVELS + 2). Quiescence stayed reachable
    from every state, because of decision 6, but this shows reachability, not
    a bound on progress.

7 Counterexamples
=================

Each counterexample below was found by a model run and names the test that
should cover it at the top level. The first is a gap in the plan. The others
were found by runs with one rule of the plan taken out of the model, to show
that the model needs that rule and the test has a case to aim at. The
counterexamples are listed in the following table.

====  ========================  =========================  ==========================  ==============================
No.   Model run                 Failing case               Fix                         Test
====  ========================  =========================  ==========================  ==============================
1     mec_ctr, forwarding from  Writes to one line in      Forward also from the       mec_model_fwd_gap: writes to
      the write stage only      cycles t and t + 2. The    update written in the       one line with one idle cycle
                                second reads the RAM in    previous cycle (decision    between them, then a read
                                the cycle the first        1).                         back and a flush image check
                                writes it, gets the old
                                value and signs the same
                                counter again.
2     mec_msg, no in-fetch      Two walks under one        Walks wait for a node in    mec_model_shared_parent_fetch:
      address rule              missing level-1 node       fetch and look it up again  reads of lines 0 and 2 at once
                                fetch it twice, and the    (MC-01).                    right after INIT, then writes
                                cache holds two copies.                                and a flush image check
3     mec_msg, fetch does not   A dirty level-0 node is    A fetch waits while its     mec_model_fetch_after_writeback:
      wait on the write-back    evicted and fetched again  node is in the write-back   a write, an eviction of its
      table                     before its write-back      table, until the write      node by another walk, and a
                                lands. The stale copy      returns.                    write to the same line at once
                                gives an old counter and
                                a data IV is signed twice.
4     mec_msg, no hazard on     A read of a line is        Same-line requests wait     mec_model_wcq_hazard: a write
      the write completion      issued while that line's   for the write completion    and a read of the same line
      queue                     data write is in flight.   queue record (5.1).         without waiting for B, with
                                                                                       slow memory write responses
5     mec_ctr, child count      A dirty child leaves its   The child count drops only  mec_model_parent_kept: cache
      dropped at eviction       parent's count at          after the parent increment  thrash with every level-0
                                eviction, and the parent   is written (MC-02).         node dirty and the pipeline
                                is evicted with the                                    busy with writes
                                increment still pending.
6     mec_ctr, unpin at the     An entry is chosen as a    Pin until the RAM write     mec_model_evict_pinned: a
      RAM read                  victim with its update     and dirty bit land          write stream on one node
                                still in the pipeline.     (MC-02).                    while a walk evicts
====  ========================  =========================  ==========================  ==============================
