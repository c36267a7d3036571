========================================
Addison-CTE DEFLATE Engine Design Review
========================================

1 Findings
==========

The plan of the DEFLATE engine was reviewed against the requirements and the
plan before design work began. Each finding below was worked through the plan
as a concrete case, and the architecture carries its fix. The last column
names the test or run that exercises the fix. The findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DF-01
     - high
     - Job A (32,768 bytes) ends in a newline and job B is
       ``abcdefg\nabcd``. Position 8 qualifies with distance 8, and backward
       extension compares byte 7 with byte -1 (job A's newline in the ring,
       or unwritten RAM after reset). The stream then holds a match that
       reaches before the job, which zlib refuses.
     - Backward extension takes at most min(8, p - next, p - s, p - d) bytes,
       a mask formed a stage ahead of the parse loop.
     - ``dfl_df01_back_to_back``, ``dfl_df01_after_reset``
   * - DF-02
     - high
     - A 40,000-byte job: position 16,382 qualifies, and a cut at the
       16,384-byte block boundary leaves a 2-byte match that no length code
       can carry. A match found in block 1's first window extends back into
       bytes that block 0 already sent as literals.
     - A position is eligible only when p + 4 is at most its block's end,
       forward extension stops there, and backward extension never goes
       below the block start. No match is cut.
     - ``dfl_df02_block_edges`` (both builds)
   * - DF-03
     - high
     - A 1 MiB random stream holds a real match now and then. Its block is
       still cheapest stored, but a literal store without the matched bytes
       would shift the stored copy.
     - Each block buffer stores every input byte at its offset. Huffman
       coding reads literals at a running offset, and a stored block copies
       the whole store.
     - ``dfl_df03_stored_matches``
   * - DF-04
     - medium
     - A 1,024-entry table read, a variable shift and a same-cycle distance
       decode do not fit 2.08 ns, and two cycles per step give 1.4 to 1.9
       bytes per cycle on level-6 text.
     - A 2^9-entry primary table whose entries give the total bits consumed,
       one loop cycle per literal or length, the distance on the next cycle,
       a secondary table for long codes.
     - Synthesis of the symbol loop alone with the full 2^9 and 2^8
       primary tables, +32.6 ps in the layout estimate (``make synth
       BLOCK=dfl UNIT=ade_dfl_dec_loop``); ``dfl_perf_inflate_text``, 3.77
       output bytes per cycle
   * - DF-05
     - medium
     - A compress job of 2^24 - 1 random bytes is sent as 1,024 stored
       blocks, 16,782,335 bytes, which a 24-bit output count wraps.
     - The output bound is stated, and every output byte count is 25 bits
       wide.
     - ``dfl_df05_max_job`` (long group, ``make -C dv/dfl test-long``)
   * - DF-06
     - medium
     - The plan argued that aliased hash entries were safe from the stored 4
       bytes alone, and gave the budget as if the stages of both buffers
       overlapped.
     - The match length is measured against the history at distance d, and a
       candidate whose first 4 bytes differ there is dropped. The budget is
       max(match, tree, encode, half the turn), the tree builder gets 1,536
       cycles, and the literal-only case is reported.
     - ``dfl_df06_hash_alias``; ``dfl_perf_deflate_text``,
       ``dfl_perf_deflate_random``
