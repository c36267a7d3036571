=========================
Addison-CTE Design Review
=========================

1 Findings
==========

The plan was reviewed against the requirements before design work began, and a
second reading of the plan added the cases DR-17 to DR-21. Each finding below
was worked through the plan as a concrete case, and the architecture carries
its fix. The last column names the test or run that exercises the fix, or says
that none exists yet. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-01
     - high
     - Record A ends in a 16,284-byte literal run and record B makes one
       sequence per window. With a one-port staging RAM the packer falls
       behind, about 2,040 sequences queue against 1,024 entries, and the
       queue overflows or the compressor waits.
     - Staging has a write port apart from its read port. The sequence queue
       holds MAX_REC_BYTES/8 entries and the literal queue MAX_REC_BYTES plus
       a few windows.
     - ``dr01_packer_bound`` (make test); packer bound proof (make formal)
   * - DR-02
     - high
     - Bucket 64: the length block entered GHASH while body blocks were still
       in the AES pipeline, so a lane summed blocks out of order. Back to back,
       record B's header reached seal_out and the lanes before A's ciphertext.
     - Every seal block goes through the AES core in issue order at one
       latency, header and length block as pass-through. The tag leaves a
       fixed time after the length block. Each stream has two lane sets used
       in turn by record.
     - ``dr02_small_buckets``, ``edge_lengths`` (make test); GHASH unit bench, 1 to 12 blocks (dv/unit/ghash)
   * - DR-03
     - high
     - Record A (context 3) is in its output phase when record B (context 5)
       starts. Copying hash powers at job start gave A the H of context 5.
     - Hash powers are read per block, by the block's own context, when the
       block leaves the AES core.
     - ``dr03_alternating_contexts``, ``seal_latency_open_load`` (make test); GHASH unit bench (dv/unit/ghash)
   * - DR-04
     - high
     - A key load for context 3 took effect while a seal of context 3 was
       dispatched but not started (nonce reuse under the new key), or while an
       open of context 3 was queued (a valid record failed AUTH).
     - Jobs accepted after a load are marked and wait at their queue head
       until setup ends. The load waits until every older job of its context
       has completed.
     - ``dr04_key_interleave``, ``key_reload`` (make test)
   * - DR-05
     - high
     - A zeroize accepted in the same cycle as a dispatch of that context let
       the job start with zeroed round keys, and its tag exposed keystream.
     - The zeroize wins over a same-cycle dispatch and acceptance. Every
       outstanding job of the context ends ZEROIZED.
     - ``zeroize_accept_race``, ``zeroize_stages``, ``zeroize_queued``, ``zeroize_in_flight``, ``zeroize_dispatch_order`` (make test). A zeroize in the exact cycle of a dispatch is not timed from the ports.
   * - DR-06
     - high
     - After a zeroize, hash powers, tag masks, round-key read registers and
       an aborted setup kept key material in flops, also across reset.
     - All such registers are reset to zero and cleared at job end, on
       zeroize and on abort, within ZEROIZE_CYCLES. Empty slots load zero into
       the round-key read registers.
     - ``zeroize_stages``, ``zeroize_key_setup``, ``keys_unreadable``,
       ``zeroize_readback`` and ``zeroize_job_copies`` (make test);
       clear-on-zeroize and latch flush assertions in ade_aes_chk and
       ade_ghash_chk. ``zeroize_readback`` zeroizes under traffic, in key
       setup and while idle, and reads every key register and cache through
       the testbench at acceptance + ZEROIZE_CYCLES. ``zeroize_job_copies``
       also reads the salt and IV copies of jobs in the control unit's seal
       dispatch register, the compressor intake, the packer and the open
       input, and the GHASH multiplier stages. It found IV copies left in
       freed packer registers and in the two registers ahead of it, which
       are now cleared on zeroize (``a_iv_cleared`` in ade_pack_chk).
   * - DR-07
     - high
     - Sixteen-byte matches ending at a window boundary needed two reads per
       window, so the parse fell behind or lost windows.
     - One 24-byte history read per cycle from four word banks, so a match end
       is known one window early.
     - ``dr07_match_ends`` (make test); window-offset cases of the compressor bench (dv/unit/lz4c)
   * - DR-08
     - high
     - Bank-conflict drops and first-candidate starts cost 13 to 21 percent
       against liblz4 default.
     - New matches extend backwards by up to 8 bytes, in the model and the
       RTL.
     - ``perf_ratio`` (make test): 1.005 against liblz4 default
   * - DR-09
     - high
     - The parse loop as planned (RAM read, rotate, compare, 14-bit add,
       select, address increment) needed about 2.9 ns against 2.08 ns.
     - No adder in the loop. Addresses are formed a stage earlier and the read
       data steers a one-hot select.
     - make synth UNIT=ade_lz4c: the parse loop meets 480 MHz in the layout estimate at the full size. make pnr: the routed compressor at the min build has 322.3 ps of setup slack at the slow corner. make pnr-default: at the default build it has 132.8 ps.
   * - DR-10
     - medium
     - Two equal records whose first beats fell one cycle apart ended
       compression on opposite slot parity, so their latencies differed.
     - The first beat of a record is accepted only in a seal cycle.
     - ``dr10_latency_gaps`` (make test)
   * - DR-11
     - medium
     - Back-to-back equal records had latencies T, T+16, T, T because a
       record's output waited for the previous one.
     - The first beat is held until the record's output phase cannot overlap
       the previous one and its buffers are free.
     - ``seal_latency_1000``, ``seal_latency``, ``seal_latency_formula`` (make test)
   * - DR-12
     - medium
     - A 16 KiB record at granule 1,024 leaves 2.5 cycles of slack against 7.5
       bytes per cycle.
     - The target stands for random data at granules 64 to 1,024 and text at
       every granule. Drain plus output offset stays within about 130 cycles.
     - ``perf_seal`` (make test). Random data at granule 4,096 is measured by
       ``perf_seal_random_g4096`` and misses the target (known issues).
   * - DR-13
     - medium
     - Inner L = 7 with a literal-length chain of 255 bytes summing to 2,055
       wrapped an 11-bit counter at MAX_REC_BYTES 1 KiB and decoded as
       success.
     - Length accumulators saturate one above MAX_REC_BYTES, and saturation is
       an LZ4 error.
     - ``lz4_malformed``, ``err_open_lz4``, ``param_limits`` (make test); ``min_lz4_malformed``, ``min_limits`` (1 KiB build)
   * - DR-14
     - medium
     - A host that pops completions only on interrupt filled the completion
       queue, and a completion was dropped or stalled an engine.
     - An entry is reserved at job acceptance, and the job port is not ready
       while accepted jobs plus unread completions fill the queue.
     - ``cpl_backpressure``, ``dr14_cpl_credit`` (make test)
   * - DR-15
     - medium
     - An early tlast on open_in after decryption began left unverified
       plaintext in the open buffer.
     - Every open failure after plaintext was written gets the zero sweep.
     - ``framing_open_beats``, ``open_sweep_written`` and
       ``open_sweep_readback`` (make test); sweep cases of the open buffer
       checker. The two sweep tests read both buffers through the testbench
       probe at every allocation. Every word a failed record wrote reads zero
       before the next record, and the words it did not write keep older
       plaintext, so ``open_sweep_readback`` fails (known issues, section 3).
       The specification sets no bound on the sweep.
   * - DR-16
     - medium
     - With one shared job FIFO, a full seal queue blocked the opens behind a
       waiting seal.
     - The job port writes straight into the seal or open queue.
     - ``seal_starved``, ``dr04_key_interleave`` (make test)
   * - DR-17
     - high
     - Record 1 is 16,000 literals then one match, record 2 gives one 3-byte
       sequence per window. At one sequence per cycle the packer never
       catches up and the output phase reads unwritten staging words.
     - The packer forms at least two short sequences per cycle and copies
       literals at 16 bytes per cycle. A checker assertion forbids reading an
       unwritten staging word.
     - ``dr01_packer_bound``, second record (make test); unwritten-word assertion in ade_pack_chk
   * - DR-18
     - high
     - Short seal records back to back: a lane set's powers, loaded at issue,
       were overwritten by a later record before the earlier blocks left the
       AES core, and then cleared, so a tag was the bare mask.
     - Powers are not held per lane set. Each block reads its power from the
       table by its own context as it leaves the AES core.
     - ``dr02_small_buckets`` (make test); GHASH unit bench with back-to-back records (dv/unit/ghash)
   * - DR-19
     - high
     - Backward extension ran below the record start into the previous
       record's bytes left in the same history buffer, giving a source at
       position -1.
     - Backward extension is limited to min(8, p - next, r) in the
       specification, the model and the RTL.
     - ``dr19_backward_start`` (make test); record-start case of the compressor bench (dv/unit/lz4c)
   * - DR-20
     - high
     - Reloading the same key and salt with an old sequence number reuses
       nonces, and a reset loses the counter.
     - A key load carries an open-only bit that leaves the context LOCKED.
       The specification requires that a load able to seal brings a key never
       used for sealing.
     - ``open_only_context``, ``zeroize_key_setup``, ``zeroize_dispatch_order`` (make test)
   * - DR-21
     - high
     - Fifteen zeroizes wrapped a 4-bit epoch, so a job accepted before them
       looked new and sealed under the next key.
     - No wrapping epoch. Zeroize sets a kill bit on every outstanding job of
       the context, and a key load waits until every older job has completed.
     - ``dr21_zeroize_repeat`` (make test)
