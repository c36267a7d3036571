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

The points below were found by the tests, by synthesis or layout, or by
reading the design, and are not fixed. Each has its reason.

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
   * - CPL1 read at a push
     - The interface datasheet has no row for a CPL1 read that meets a
       completion push, and does not say what CPL1 returns or pops with the
       queue empty. ``cpl_pop_push_empty``, ``cpl_pop_push_busy`` and
       ``cpl_pop_push_near_full`` check the outcome that follows from
       section 9 and from the rule that no completion is dropped: a read up
       to the push cycle pops the older entry or nothing, the pushed entry
       stays, and CPL_COUNT is unchanged when an older entry is popped. The
       value CPL1 returns with the queue empty is not checked (it read zero
       in these runs).

4 DEFLATE Engine Open Points
============================

The DEFLATE engine meets every target of its plan in ``make test`` (README
section 6). Its open points, the checks not yet run and the weaknesses found
so far are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - Coverage, proofs and layout not run
     - The DEFLATE engine is not yet part of ``make coverage`` or ``make
       pnr``. Line and branch coverage, the proofs of the copy engine that
       the plan names (output limit and history reads) and the layout were
       not run for it. Its only proof in ``make formal`` is the job
       conservation of the control unit.
   * - Longest compress job outside CI
     - ``dfl_df05_max_job`` (DF-05) compresses 2^24 - 1 random bytes in
       about 2.6 million cycles, about 13 minutes in the simulator, so it is
       in the long group (``make -C dv/dfl test-long``), which CI does not
       run. It passed once on the current design.
   * - Netlist slack before repair
     - ``make synth BLOCK=dfl`` meets 480 MHz in the layout estimate for
       every unit and the top (+67.9 ps), but the netlist as written has
       negative slack (the top -1,217.8 ps, ade_dfl_copy -1,027.3 ps,
       ade_dfl_match -543.5 ps) on high-fanout nets that synthesis leaves to
       layout buffering.
   * - Thin synthesis margins
     - ade_dfl_match meets the clock by 6.5 ps and its parse loop alone by
       4.5 ps in the synthesis estimate, ade_dfl_ctl by 15.5 ps and
       ade_dfl_copy by 10.2 ps, short of an aim of 50 ps. Synthesis trades
       spare time for area, and by its own guess builds of the matcher and
       the copy engine for speed would leave about 870 ps and 1,120 ps. The
       worst estimated paths run from the parse's continuation ring to a
       history bank read enable and from the copy engine's token queue to
       its accepted byte count.
   * - Literal-only blocks
     - A block that holds only literals and is sent dynamic takes a cycle
       per four literals in the encoder, so 64 KiB of such data compresses at
       3.30 input bytes per cycle (``dfl_perf_deflate_literal``), below the
       4 bytes per cycle of the text and random targets. Streams of
       Huffman-only or RLE strategy decompress at about one byte per cycle,
       because the symbol loop decodes one literal per cycle.
   * - Matcher rate on long text
     - Past 64 KiB of a job, each hash entry older than 2^16 bytes is
       checked through the parser's history read port, which holds the
       pipeline. The matcher then takes about 7.5 bytes per cycle on text.
       The encoder sets the compress rate on text, so the target is met.
   * - Tree builder bound
     - The budget of 1,536 cycles per block is shown for 4 KiB blocks and
       for the code-length alphabet (microarchitecture section 6.3), but not
       for the literal/length alphabet of a 16 KiB block. There the length
       limit is bounded at 138 cycles, more than the 101 that the other steps
       leave, while the most found is 78 cycles and the worst block takes
       1,413 cycles (``make -C dv/dfl/unit/tree test``). The overflow search
       that closes the smaller cases is not run at 16 KiB, because its states
       grow too fast. The budget assertion checks every simulated block.
   * - Unit size
     - ade_dfl_enc is about 146,000 cells (27,000 table flops), ade_dfl_dec
       about 108,000 and ade_dfl_tree about 87,000, above the size that is
       laid out whole.
   * - Untested from the ports
     - The saturation of IN_BYTES needs an input packet above 16 MiB and is
       not tested.
