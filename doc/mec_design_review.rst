======================================================
Addison-CTE Memory-Encryption Controller Design Review
======================================================

1 Findings
==========

The plan of the memory-encryption controller was reviewed against the
requirements and the plan before design work began, by a reviewer who had no
part in the plan. Each finding below was worked through the plan as a
concrete case, and the architecture carries its fix. The last column names
the test or run that exercises the fix. The findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - MC-01
     - high
     - After INIT the cache is empty. A read of line 0 starts a walk for
       level-0 node 0 and a read of line 8 starts a second walk for node 1.
       Both find no cached ancestor and fetch the same parent nodes, which
       are then cached twice. Later write-backs increment one counter in
       each copy, the second copy is written back with a stale counter, and
       the next fetch of node 0 fails its MAC with no attacker while the
       older copy verifies and reuses a node IV.
     - The walk table holds the address of every node in fetch. A walk that
       needs a node that another walk is fetching waits for that fetch and
       looks it up again. The tree checker asserts unique tags.
     - ``mec_mc01_walk_sharing`` (both builds), ``mec_model_shared_parent_fetch``, tree bench ``tree_shared_parent_fetch``, message model of ``make model``
   * - MC-02
     - high
     - A write hits level-0 node N in entry e, and the counter pipeline
       writes the incremented counter three cycles later. In between, a
       walk picks e as its victim and writes N back with the old counter or
       drops it clean. The line is written under the new counter, so its
       next read fails its MAC and its next write reuses an IV. A dirty
       child's eviction also lowers its parent's child count while the
       parent's increment is still in the pipeline, so the parent can be
       evicted stale.
     - Every counter update pins its entry from the tag hit until its RAM
       write and dirty bit land. A parent's child count drops only after its
       increment has been written.
     - ``mec_mc02_thrash_writes`` (both builds), ``mec_model_parent_kept``, ``mec_model_evict_pinned``, ``mec_model_fwd_gap``, tree bench ``tree_parent_kept`` and ``tree_evict_pinned``, counter-pipeline model of ``make model``
   * - MC-03
     - high
     - Line 5 is written three times and signed under IV {3, 0, 5}, and the
       image is copied. A reset clears the keys and root counters, the key
       vault loads the same keys, and INIT restarts every counter at zero.
       The third write of line 5 is signed again under the same IV and key,
       and the copied line verifies.
     - Every INIT takes a fresh 128-bit nonce from the key port, and the MAC
       key of that INIT is derived from K3 and the nonce. INIT is refused
       without a nonce loaded since the last INIT, reset or zeroize.
     - ``mec_mc03_nonce_replay``, ``mec_init_refused``
   * - MC-04
     - medium
     - Writes may hold half of the 32 request entries, each from AW until
       its memory B, about 143 cycles at AES-256, so writes carry about 7.2
       bytes per cycle against the target of 8.
     - The tweak is asked for at AW. A write frees its entry when its data
       and MAC beats have left, and a write completion queue of REQ_DEPTH
       records keeps the B order and the line hazard until the memory writes
       return. An entry then lives about 75 cycles, for about 13.6 bytes per
       cycle.
     - ``mec_mc04_write_rate_128`` and ``mec_mc04_write_rate_256`` (both miss the target, known issues section 2)
   * - MC-05
     - medium
     - A walk evicts dirty node V and its fetch lands in V's freed entry. If
       V's write-back beats are read from that entry after memory
       backpressure has held them, the fetched node overwrites V first, and
       V reaches memory as a mix of two nodes that fails its MAC on the next
       fetch.
     - An evicted dirty node is copied into a write-back buffer of WALKS + 2
       nodes, from which it is signed and sent, and its entry is free for the
       fetch at once.
     - ``mec_mc05_writeback_backpressure`` (both builds), ``mec_model_fetch_after_writeback``, tree bench ``tree_fetch_after_writeback`` and ``tree_backpressure``

2 Model Findings
================

The Murphi models of ``make model`` (``doc/mec_model.rst``) found one gap in
the plan. Forwarding in the counter pipeline only from the update in the
write stage lets an update read the RAM in the cycle the previous update of
the same entry writes it, so one counter value is signed twice. The fix is
to forward also from the update written in the cycle before. It is covered
by ``mec_model_fwd_gap`` and the tree bench's ``tree_forwarding_gap``.
