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
   * - mec_mc04_write_rate_128
     - Measures the memory-encryption controller's sequential full-line
       write rate at AES-128 and misses the target of 8 bytes per cycle
       (section 2).
   * - mec_mc04_write_rate_256
     - The same at AES-256 (section 2).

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
   * - Memory-encryption controller, sequential full-line writes
       (``make test``, ``mec_mc04_write_rate_128`` and ``_256``)
     - 5.65 B/cycle (AES-128), 5.39 B/cycle (AES-256)
     - 8 B/cycle
     - A write holds its request entry for about 155 cycles from AW, where
       the plan expects about 75, because the tree unit returns lookup
       results in batches of eight, often 116 to 130 cycles apart, on a
       dirty and full metadata cache (a fetch waits for its victim's
       write-back, then for the parent increment). The request unit also
       runs one data sequence at a time. With the metadata cached the rate
       is 7.82 and 6.79 B/cycle.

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
   * - Status latency proof bounded
     - The proof that the first beat of a failed or raw record leaves
       exactly STATUS_LAT after its release (formal/lz4d, task status) is
       bounded at 18 steps, because depth 24 did not finish within the
       900 s limit. At 18 steps a second record behind the first is reached
       only in its fastest case, and the proof assumes a stored payload of
       at least 61 bytes, the least that the open buffer releases. The
       checker asserts the same timing in every simulation, and
       ``open_status_short`` measures it from the ports.
   * - Layout at reduced size only
     - Every unit passes layout alone at the min build, each by ``make pnr
       UNIT=...``, and the open buffer and the compressor also pass at the
       default build (``make pnr-default``, doc/physical.rst). The other five
       units at the default build and the whole block at either build were
       not laid out. The 1R1W memories of the default build take about 47 %
       more macro area with the two smaller register files.
   * - Paths between units
     - Each unit is laid out alone against port delays that compose (a
       minimum input delay of zero against a minimum output delay of zero),
       but no path from one unit to another is timed, because the top is
       not laid out. The wires between units are taken to fit in the
       416.6 ps maximum port delays.
   * - Port timing reference
     - Port delays count from the clock pin of the first register that the
       timer lists. In one layout of ade_lz4c the clock tree reported an
       insertion delay of 163 ps to 407 ps at the slow corner and that
       register sat at 367 ps, so the port timing of that unit depends on
       which register it is.
   * - Compressor clock skew
     - The clock tree step of ade_lz4c reports a setup skew of 235 ps at the
       slow corner (the 50 ps uncertainty included) from an emitter flop to
       a macro clock pin, and the unit takes 11,013 hold buffers at the min
       build. The cause has not been looked into.
   * - Netlist slack before repair
     - make synth meets 480 MHz in the layout estimate (the whole top
       +68.3 ps, on the decompressor's lane plan), but the netlist as
       written has negative slack (the top -2,097.6 ps) on high-fanout nets
       that synthesis leaves to layout buffering, such as the lane selects
       of the decompressor's beat assembly and the input beat into the
       compressor hash multipliers. The layouts of every unit at the min
       build, and of the compressor and the open buffer at the default
       build, close these paths. The other units were not laid out at the
       default build.
   * - Thin synthesis margins
     - In the layout estimate of ``make synth BLOCK=cte`` ade_ctl meets the
       clock by 0.7 ps, ade_lz4c by 6.8 ps and ade_aes by 10.5 ps. After
       layout at the min build every unit has at least 190.9 ps of setup
       slack at the slow corner.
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
       buffer before its next allocation and measure no sweep time.
   * - Decompressor storage across a reset
     - A reset clears both open buffers, but the decompressor's parse and
       fetch rings, copy registers, output queue and output history are not
       reset and keep bytes of the last records it released. Only records
       that passed their verdict reach the decompressor, and the offset
       check keeps a new record from reading back past its own start, so no
       port shows these bytes.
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
   * - Zeroize in flight in the harness
     - With its race flag set, ``Env::zeroize`` brings the model up to date
       only after the response to the register write. A seal record whose
       output ends while the write is in flight can be cut off by the block
       and still be expected whole, so a test can report a false mismatch
       there. ``zeroize_in_flight`` makes this call and passes on its listed
       seed.

4 DEFLATE Engine Open Points
============================

The DEFLATE engine meets every throughput and size target of its plan in
``make test`` (README section 6). Its open points, the checks that did not
pass or were not run and the weaknesses found so far are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - Layout not run at full size
     - The DEFLATE block was not laid out whole at either build, and
       ade_dfl_ctl, ade_dfl_tree, ade_dfl_enc and ade_dfl_dec were not laid
       out at the default build. ``make pnr-default BLOCK=dfl`` was not run
       as one call: ade_dfl_match, ade_dfl_blk and ade_dfl_copy were laid out
       at the default build one at a time by the same command
       (``doc/physical.rst`` section 8.5). The gate-level checks ran at the
       min build only.
   * - Decoder cycle bound proved in parts
     - The bound of the interface datasheet section 7 for a decompress job
       rests on stage bounds proved by k-induction at depth 2
       (``formal/dfl_dec_loop``, ``dfl_dec_hdr``, ``dfl_dec_build`` and
       ``dfl_dec_stored``), composed by hand in microarchitecture section
       8.9. No tool checks the composition. The input stage's latency and
       the copy engine's share rest on their construction and on
       ``a_cycle_bound`` in ade_dfl_top_chk, which checks the whole bound
       with 2 x OUT_BYTES in every simulation, leaving out cycles in which
       the input is not offered or the output not taken and cycles of a
       job with an earlier one in flight. The tables have no reset, so the
       loop proof assumes that the entry read by a step keeps the builders'
       write rules, and only simulation checks it (``a_step_sec_entry`` and
       ``a_step_entry_bits``). The heaviest stream found
       reaches 22 % of the bound and 96 % of the sum of its stage bounds
       (``dfl_dec_cycle_bound``). The induction helpers on the lengths
       position and on the builders' counters have no simulation twin.
   * - Copy engine proof at a reduced window
     - ``formal/dfl_copy`` proves the output limit and the history reads
       with a 64-byte history (``INF_WINDOW_LOG`` 6), so that short jobs
       wrap it. The history sizes of the builds (4 KiB and 32 KiB) are
       checked by the same assertions in simulation only.
   * - DF-05 cover point outside CI
     - ``df05_output_past_24_bits`` is reached only by ``dfl_df05_max_job``,
       which took 9.7 minutes of processor time on the coverage build, so
       ``make coverage`` runs it only with ``DFL_LONG=1`` and otherwise
       reports the point as NOT RUN without failing. CI does not set it, and
       the point has not been hit in a coverage run yet.
   * - CI time
     - ``bash .ci/run`` on a clean clone took 2,540 s (42 minutes) on 8
       cores with other work beside it, against an aim of half an hour.
       Before the memory-encryption controller joined, it took 1,977 s on
       idle cores. The controller adds its lint, elab and tests (its tree unit
       bench builds and runs at both builds) and its tree unit mutant rows,
       which were not timed apart, and the decoder stage proofs add about
       390 s of one core beside the simulations. Of the rest, most goes into
       ``make coverage``, whose two DEFLATE coverage builds spend most of
       their compile time in the largest generated files.
   * - Proof helpers without a simulation twin
     - To close the induction, the copy engine proof also asserts the
       pointers of its queues, the order of tokens in the token queue, the
       byte positions of the chunk, lane and beat stages and the bytes per
       job in the output queue, which ade_dfl_copy_chk does not check. The
       job conservation proof of the control unit (``formal/dfl_ctl``)
       also asserts that each flop FIFO of the
       unit keeps its write pointer at the read pointer plus its count, that
       each result queue holds the reports of started jobs not yet paired,
       and that each completion push reaches the push port of its direction.
       ``ade_dfl_ctl_chk`` checks the reports through its own counters and
       has no assertion on the FIFO pointers or the push wiring, because
       the checker binds only to the ports and signals of ``ade_dfl_ctl``
       and the RAM form of ``ade_fifo`` does not keep that pointer relation.
   * - Longest compress job outside CI
     - ``dfl_df05_max_job`` (DF-05) compresses 2^24 - 1 random bytes in
       about 2.6 million cycles, about 13 minutes in the simulator, so it is
       in the long group (``make -C dv/dfl test-long``), which CI does not
       run. It passed once on the current design.
   * - Netlist slack before repair
     - ``make synth BLOCK=dfl`` meets 480 MHz in the layout estimate for
       every unit and the top (+33.6 ps), but the netlist as written has
       negative slack (the top -1,217.8 ps, ade_dfl_copy -1,162.1 ps,
       ade_dfl_match -543.5 ps, ade_dfl_tree -74.9 ps) on high-fanout nets
       that synthesis leaves to layout buffering.
   * - Tree builder steps not proved equal
     - The depth pass of the code builders takes eight nodes per cycle and
       the code step two lengths, so ade_dfl_tree finishes a block in fewer
       cycles than the revision before and is not cycle-equal to it, and no
       ``make equiv-rtl`` was run. Its codes, sizes and block types rest on
       the model comparison of ``make -C dv/dfl test`` and ``test-min``, the
       tree unit bench at both builds and mutant row 55.
   * - Decoder split not proved equal
     - ``make equiv-rtl UNIT=ade_dfl_dec`` against the revision before the
       split into sequencer and code-length stages ended without a verdict
       twice: without a reset after 2,033 s, and with ``EQUIV_RESET=rst_n``
       at its budget of 3,000 s, with 1,092 registers left without a
       partner. The split rests on ``make -C dv/dfl test`` and ``test-min``,
       the decoder unit bench and the seven moved mutant rows.
   * - Thin synthesis margins
     - ade_dfl_match meets the clock by 6.5 ps and its parse loop alone by
       4.5 ps in the synthesis estimate, ade_dfl_ctl by 11.1 ps, ade_dfl_copy
       by 34.6 ps and ade_dfl_tree by 29.0 ps, short of an aim of 50 ps.
       Synthesis trades spare time for area, and by its own guess builds of
       the matcher and the copy engine for speed would leave about 870 ps and
       1,120 ps. The worst estimated paths run from the parse's continuation
       ring to a history bank read enable and from the copy engine's token
       queue to its accepted byte count. After layout at the min build the
       worst setup slack at the slow corner is +237.5 ps in ade_dfl_match and
       +510.0 ps in ade_dfl_copy (``make pnr UNIT=...``).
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
   * - Tree builder budget by derivation
     - The budget of 1,536 cycles per block holds by the derived worst case
       of microarchitecture section 6.6, 1,492 cycles at 16 KiB and 1,393 at
       4 KiB. At 16 KiB the
       length limit is bounded at 102 cycles by the search over depth
       profiles and weight floors (``make -C dv/dfl/unit/tree limit-bound``),
       a program and not a proof checked by a tool, and the least count
       total of its 102-cycle profiles was not computed. The most found from
       a count set is 78 cycles, and the worst simulated block takes 1,377
       cycles (``make -C dv/dfl/unit/tree test``). The budget assertion
       checks every simulated block.
   * - Unit size
     - ade_dfl_enc (142,661 cells after synthesis at the min build, with
       about 27,000 table flops), ade_dfl_dec (113,783) and ade_dfl_tree
       (85,222) are above the 40,000 cells up to which a block is laid out
       whole, so each is laid out alone as one unit.
   * - Timed register tests without a planted fault
     - The tests that place a completion pop or an IRQ_STATUS clear in the
       cycle of a completion push (``dfl_cpl_pop_push_*``, ``dfl_irq_w1c_*``
       and their record engine twins) have not been run against a planted
       fault in the completion queue's count or the interrupt status
       priority.
   * - Untested from the ports
     - The saturation of IN_BYTES needs an input packet above 16 MiB and is
       not tested.

5 Memory-Encryption Controller Open Points
==========================================

The memory-encryption controller is built with all seven units wired in
``ade_mec_top`` and runs its top-level tests, its tree unit bench and its
Murphi models. It is not released. Its failing tests are in section 1, and
its other open points, the checks not yet run and the weaknesses found so
far are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - Coverage not yet run
     - ``make coverage`` measures the record engine and the DEFLATE engine
       only. Line, branch and cover-point coverage of the controller has not
       been measured, and ``make coverage BLOCK=mec`` fails with that
       message.
   * - Formal proofs not yet run
     - The properties of the plan (no R beat before its compare has passed,
       one response per accepted request, an inclusive cache with unique
       tags and exact child counts that never evicts a pinned entry or one
       with cached children, and the memory ordering rule) are concurrent
       assertions in the checkers, run in every simulation. No SymbiYosys
       proof of them is in ``make formal``.
   * - Layout not yet run
     - ``make pnr`` and ``make pnr-default`` take the record engine and the
       DEFLATE engine only, and fail for ``BLOCK=mec``. The controller has
       no layout settings, and its XTS unit (about 233,000 cells) and MAC
       unit (about 125,000) are far above the 40,000 cells up to which a
       block is laid out whole.
   * - Mutant rows held
     - Rows 62 to 91 of ``scripts/mutants/table.csv`` are the controller's
       30 rows, drawn once and committed before any run. The 10 rows of the
       tree unit run in ``make mutants`` against the tree unit bench, whose
       tests pass. The other 20 rows carry the result ``held``: ``make
       mutants`` prints them and does not run them, because the controller's
       top-level list still has failing tests (section 1). They join when
       that list passes.
   * - Init rate
     - The plan gives one node per 4 cycles for the init engine. The tree
       unit measures about 8.7 cycles per node at the default build and 17.4
       at the minimum, against a 64-cycle memory, because node writes in
       flight are limited by the 2^SLOT_W memory IDs of the tree unit and
       the WB_DEPTH write-lane node contexts of the MAC unit. The datasheet
       states the rate as measured.
   * - Walk lookups
     - A walk looks up one level every two cycles, where the plan gives one
       level per cycle.
   * - Thin synthesis margins
     - ``make synth BLOCK=mec`` on the present RTL at the slow corner meets
       480 MHz in every unit and the top on the estimate that the target
       checks, but thinly for ade_mec_ctl (+0.1 ps), ade_mec_req (+1.2 ps),
       ade_mec_tree (+6.6 ps) and the top (+4.2 ps). The netlist as written
       misses in ade_mec_ctl (-90.8 ps), ade_mec_tree (-13.6 ps) and the
       top (-193.7 ps). These paths were not yet pipelined further.
   * - Register same-cycle case open
     - A zeroize acts on the ports from the cycle after its CMD write takes
       effect, because the control unit's zeroize output is registered. The
       memory port loads its address register in the cycle before it offers
       the address, and it sees the registered zeroize only from the cycle
       after the write takes effect. An address loaded in the cycle the
       write takes effect is therefore still offered in the next cycle and
       taken, and no new transaction starts after that cycle. The datasheet
       states this. Acting in the same cycle would need a path from the
       register port to every unit.
   * - Repeated testbench pieces
     - The argument parsing of ``dv/mec/tb/tb_main.cpp`` and parts of the
       register and reset drivers of ``dv/mec/tb/tb_env.cpp`` repeat those of
       the other blocks' harnesses (``dv/tb``, ``dv/dfl/tb``), and the
       control unit's register-port instance repeats the other blocks'. They
       were not moved to ``dv/common``.
   * - Tree unit mutants waived
     - Two of the tree unit's mutant rows survive their bench and are waived
       with their reasons in the table. Row 79 changes the tree height of
       regions of 2^25 lines or more, which no test runs because their INIT
       writes over 4 million nodes. Row 85 turns the round-robin pick of the
       tree unit's operation arbiter into a fixed priority, and no test
       bounds how long a request lookup waits behind walk and parent
       operations.
