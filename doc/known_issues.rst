============
Known Issues
============

1 Failing Tests
===============

The tests of ``make test`` that fail on the current design are listed in the
following table. The test runner reports each of them as an expected failure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - perf_seal_random_g4096
     - Measures the seal throughput target on random 16 KiB records at a
       granule of 4,096 bytes and misses it (section 2).
   * - open_sweep_readback
     - Expects every word of the open buffer of a failed record to read zero
       when the buffer is allocated again. The sweep clears the words that
       the failed record wrote, as the specification states, and the words
       it did not write keep plaintext of earlier records that passed
       (section 3, Open buffer residue).
   * - dfl_unit_tree_slow
     - A literal/length alphabet whose Huffman tree is 18 deep (literal
       counts 1, 2, 3, 5 and on to 4,181, with end of block 1) gets one length
       of 14 where the steps of specification section 5.4 give 15. The code
       written is over-subscribed, so zlib's inflate would refuse the block.
       Trees 16 and 17 deep are coded as specified.
   * - dfl_unit_tree_fast
     - The same block as ``dfl_unit_tree_slow``, run at full rate.
   * - dfl_unit_tree_reset
     - The tree builder raises ``tree_enc_wr_en`` for one cycle in reset
       when it starts from a random state, so a write strobe comes from a
       flop that reset does not clear. The jobs rerun after the reset also
       hold the block of ``dfl_unit_tree_slow``.
   * - dfl_regs_enable_running
     - CMP_EN is cleared while a started compress job runs and the next job
       waits for the matcher. The control unit takes back its job offer to
       the matcher before the matcher has taken it, and the matcher
       checker's job hold assertion (``a_job_hold``) stops the simulation.
       The same sequence with DEC_EN passes.
   * - dfl_regs_enable_toggle
     - Clears CMP_EN and DEC_EN at random under traffic and fails in the
       same way as ``dfl_regs_enable_running``. The same traffic with only
       DEC_EN toggled passes (``dfl_regs_dec_enable_toggle``).

2 Missed Targets
================

The targets of the requirements that are measured as missed are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 14 10 46

   * - Target
     - Measured
     - Required
     - Reason
   * - Seal throughput, 16 KiB random records, granule 4,096 (``make test``,
       ``perf_seal_random_g4096``)
     - 6.39 B/cycle
     - 7.5 B/cycle
     - Random data is sent raw and pads a 16,384-byte record to a 20,480-byte
       bucket, 25 % longer than the plaintext. seal_out carries 8 bytes per
       cycle, so the output port bounds the rate at about 6.4 plaintext bytes
       per cycle. Meeting the target would need a wider seal output.

3 Weaknesses and Open Points
============================

The points below were found by the tests, by the unit designers or by reading
the design, and are not fixed. Each has its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - Packer bound proof depth
     - The packer progress proof (formal/pack) is bounded, not proved for
       every depth, at 128-byte records. It runs 29 steps with any records,
       which reaches the first reads of the shortest records, and 43 steps
       with 128-byte records and any sequences, which reaches the first read
       of the first record. With every input fixed (128-byte records at
       granule 64 and one sequence pattern) it runs 95 steps, which covers
       two back-to-back records up to the last staging read of the second at
       step 87. Induction did not close in two attempts, because the helper
       invariants on staging buffer ownership and on the formation work held
       in the sequence banks are not written. The bound across records is
       checked in simulation by an assertion in ade_pack_chk and by
       ``dr01_packer_bound``.
   * - Layout at reduced size only
     - Every unit passes layout alone at the min build in one call of
       ``make pnr``, and the open buffer and the compressor also pass at the
       default build (``make pnr-default``, doc/physical.rst). The other five
       units at the default build and the whole block at either build were
       not laid out. The 1R1W memories of the default build take about 47 %
       more macro area with the two smaller register files.
   * - Port timing reference
     - Port delays count from the clock pin of the first register that the
       timer lists. In one layout of ade_lz4c the clock tree reported an
       insertion delay of 163 ps to 407 ps at the slow corner and that
       register sat at 367 ps, so the port timing of that unit depends on
       which register it is.
   * - Compressor clock skew
     - The clock tree step of ade_lz4c reports a setup skew of 235 ps at the
       slow corner (the 50 ps uncertainty included) from an emitter flop to
       a macro clock pin, and the unit takes the most hold buffers (10,275).
       The cause has not been looked into.
   * - Netlist slack before repair
     - make synth meets 480 MHz in the layout estimate (the whole top
       +65 ps for release 1.0), but the netlist as written has negative slack
       (the top -1,548 ps) on high-fanout nets that synthesis leaves to layout
       buffering, such as the input beat into the compressor hash
       multipliers. The default-build layouts of the compressor and the open
       buffer close these paths, and the other units were not laid out at
       the default build.
   * - Decompressor timing margin
     - ade_lz4d meets the clock by about 46 ps in the synthesis estimate.
   * - Unit size
     - ade_aes is about 128,000 cells and ade_ctl about 48,000 at the default
       build (the context table is in reset flops), both above the size that
       is laid out whole.
   * - Zeroize read-back in part
     - ``zeroize_readback`` reads the key storage of the block through the
       simulation models in every cycle from the ZEROIZE write to
       acceptance + ZEROIZE_CYCLES. It covers the held key and salt of the
       key port, the 15 round-key caches with their read registers and macro
       output latches, both power caches and their latches, the GHASH
       operand register, the key expansion, hash-subkey and power setup
       registers, the context salt and state, and the tag masks and
       accumulators of the lane sets. ``zeroize_job_copies`` runs the same
       traffic and also reads the IV copies of jobs in the packer (record
       table, phase, item, both issue stages with their counters and the
       request), the salt, IV, issue queue counters and request of the open
       input, the IV of the seal dispatch register of ade_ctl and of the
       compressor intake, and the GHASH multiplier operands and partial
       products. The round states of killed blocks are not read. Neither
       test runs on the gate-level netlist, because both read storage by its
       RTL name. A zeroize in the exact cycle of a dispatch is not timed from
       the ports.
   * - Latch flush checked in simulation only
     - The AES and GHASH checkers assert that no cache output latch holds a
       word of a zeroized entry, read before its zero write, at
       ZEROIZE_CYCLES after the broadcast (``a_latch_flushed``). With the
       flush read taken out of a copy of ade_aes_rkey, the assertion failed
       in ``zeroize_stages`` and ``zeroize_readback``. With it taken out of a
       copy of ade_ghash, it failed in ``zeroize_stages``,
       ``zeroize_readback`` and ``zeroize_in_flight``. The assertion is not
       part of a formal proof.
   * - Open buffer residue
     - The zero sweep of a failed open clears the words written for that
       record and no others. ``open_sweep_written`` and
       ``open_sweep_readback`` read both open buffers through the testbench
       probe whenever a buffer is allocated, after early ``tlast`` at every
       beat of a 200-byte record and at a spread of beats of a 4,000-byte
       record (960 bytes at the min build), late ``tlast`` and a wrong tag.
       Every word that the failed record wrote reads zero, and the other
       buffer keeps its record. The words that the failed record did not
       write still hold plaintext of earlier records. Because both buffers
       serve every context, such words can belong to another context or to a
       context zeroized since. The specification keeps this scope, which
       clears all plaintext that did not pass its verdict, because a sweep
       of the whole buffer would hold it for MAX_REC_BYTES / 16 cycles after
       every failure. It sets no bound on the sweep, so the tests check the
       buffer before its next allocation and measure no sweep time. The last word written
       also stays in the write register of ade_obuf_wr, which is not read.
   * - Combinational job_ready
     - ``job_ready`` depends on ``job_op`` through a two-way multiplexer, so
       the job port has a path from an input to an output.
   * - Small open records
     - With two open buffers and the fixed verdict latency, buckets of 64 and
       256 bytes open at about 2.7 and 5.3 sealed bytes per cycle.
   * - Small seal records
     - The next seal record waits at least about 12 cycles after the last
       beat of the previous one, while the compressor drains.
   * - Literal pop path
     - The packer's literal pop is formed combinationally from the
       compressor's literal count, a path across two units.
