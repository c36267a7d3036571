===============
Physical Design
===============

1 Layout Flow
=============

Every unit is laid out alone, because the whole block at the min build is
about 406,000 cells after synthesis, far past the 40,000 at which a block can
still be laid out at once. Each unit is synthesized on its own from the min
build (``rtl/build_min.f``: 4 contexts, 1 KiB records, a 1,024-entry hash
table), and the router takes that netlist through floorplan, placement, clock
tree, global and detailed routing under the stock OpenROAD-flow-scripts. All
units share one configuration (``pnr/config.mk``) and the constraints of
``syn/ade_cte.sdc`` (section 2.1). The tools that run each step are listed in
``tools/README.rst``.

``make pnr`` runs every unit, three at a time (``PNR_JOBS``), and then the
gate-level checks of section 5. ``make pnr UNIT=ade_obuf`` runs one unit and
skips them. The results go to ``build/pnr`` (``PNR_DIR``).

A unit passes when every signal net is routed, the router leaves no design
rule violation, no setup, hold, reset recovery or reset removal slack is
negative at either corner, and the equivalence check proves the routed
netlist equal to the RTL, in one check or, for the units of
``pnr/parts.txt``, by parts (section 8.2). A slack that the results do not
hold counts as a failure. The target fails when any unit does not pass.

2 Settings
==========

The settings of ``pnr/config.mk`` are listed in the following table.

======================  ================================  ==================================================
Setting                 Value                             Purpose
======================  ================================  ==================================================
PLATFORM                asap7                             RVT cells, NLDM libraries
CORNERS                 WC BC                             Slow (SS) and fast (FF) libraries, both timed
CORNER                  WC                                Corner used for repair
ADDITIONAL_LEFS/LIBS    fakeregfile_*, fakeram7_*         Every macro shape that the RAM wrappers pick
GDS_ALLOW_EMPTY         fake.*                            The fake macros have no GDS
MACRO_PLACE_HALO        2 2                               Halo in um around each macro
CORE_UTILIZATION        40                                Percent, macros included
PLACE_DENSITY           0.60                              Target density of global placement
HOLD_SLACK_MARGIN       25                                ps of hold margin in every repair
PRE_CTS_TCL             pnr/reset.tcl                     Reset timing from the clock tree on
PRE_GLOBAL_ROUTE_TCL    pnr/reset.tcl                     Recovery and removal checks in the timer
PRE_FINAL_REPORT_TCL    pnr/reset.tcl                     Recovery and removal checks in the timer
POST_FINAL_REPORT_TCL   pnr/report.tcl                    Figures of section 3 per corner
======================  ================================  ==================================================

The hold margin is set above zero because the final timing uses parasitics
extracted from the routed wires, which can take several picoseconds from
the estimate that the last repair used.

2.1 Constraints
---------------

The constraints define one clock and separate minimum and maximum delays on
every port. Their values are listed in the following table.

==========================  ========  ==================================================
Constraint                  Value ps  Note
==========================  ========  ==================================================
Clock period (clk)          2,083     480 MHz
Setup uncertainty           50
Hold uncertainty            20        Same edge, so no cycle jitter
Input delay, maximum        416.6     A fifth of the period
Input delay, minimum        104.15    A twentieth of the period
Output delay, maximum       416.6     A fifth of the period
Output delay, minimum       0
==========================  ========  ==================================================

The port delays count from the clock pin of one register of the unit
(``-reference_pin``), because the logic on the other side of each port is
clocked by the same tree and launches and captures at its insertion delay.
Before the clock tree is built, every clock pin is ideal and the delays count
from the clock edge, as in synthesis. Once the tree is built, the reference
pin carries the insertion delay of each corner, which at ``ade_obuf`` is
123 ps at the slow corner and 76 ps at the fast one. A single source latency
on a virtual clock for the ports fits only one corner, because the tree at
the fast corner is about half as long. At 200 ps, with the tree built to that
latency at the slow corner, ``make pnr UNIT=ade_obuf`` inserted 2,627 hold
buffers, with chains of seven on outputs at the fast corner.

The register is the first that the timer lists, so the port timing follows
that register's leaf of the tree. Where the tree is balanced this is within
a few ps of every other register. In one layout of ``ade_lz4c`` the clock
tree step reported an insertion delay of 163 ps to 407 ps at the slow corner,
and the reference register sat at 367 ps.

A unit's ``rst_n`` is driven by the synchronizer flop of the top, so in
layout it takes the port delays of a data input, and its recovery and removal
are timed like any other path. Synthesis and the layout steps up to placement
see the reset as one unbuffered net of thousands of loads, so the constraints
cut it there. Placement builds the reset buffers, and ``pnr/reset.tcl`` takes
the cut back at the start of the clock tree step, so every repair from the
clock tree on times the reset. At the top, which is synthesized but not
laid out, the cut is on the synchronized net ``rst_sync_n`` instead, and the
top's own ``rst_n``, which reaches only the synchronizer, stays cut in every
run.

3 Results
=========

The figures of each unit are in the following table. Cells exclude taps and
fillers, and the area is that of the cells and macros. Slacks are worst
slacks in ps at the slow (WC) and fast (BC) corners after routing, with
extracted parasitics. Every total negative slack is zero.

=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit         Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_ctl     16,714       0     2,342   17,190    0     250.5     74.7     928.5     24.1  pass, 35 s
ade_obuf    12,571       4     3,315   13,205    0     794.2     70.0   1,226.4     21.2  pass, 42 s
ade_ghash   53,121       0     6,740   53,668    0     900.4     60.0   1,062.7     23.1  pass, 116 s
ade_pack    40,606       8     6,713   41,723    0     203.6     48.5     718.3     21.8  pass, 166 s
ade_lz4d    63,378       0     8,538   63,456    0     186.6     74.1   1,003.4     23.9  pass, 77 s
ade_lz4c   108,057      48    19,578  110,266    0     322.3     64.5   1,037.9     21.0  pass, 343 s
ade_aes    178,403       0    21,667  178,324    0     593.5     43.4     945.4     15.7  pass, 127 s
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset recovery and removal slacks of each unit are listed in the
following table, in ps after routing. Each is the worst path from ``rst_n``
to an asynchronous pin of a register.

=========  ===========  ==========  ===========  ==========
Unit       WC recovery  WC removal  BC recovery  BC removal
=========  ===========  ==========  ===========  ==========
ade_ctl        1,151.4       118.9      1,397.1       100.8
ade_obuf       1,163.2       169.0      1,387.7       127.2
ade_ghash      1,064.8       151.1      1,345.6       117.9
ade_pack       1,242.8        90.8      1,434.4        83.1
ade_lz4d       1,292.8       104.7      1,454.1        90.4
ade_lz4c         788.9        65.1      1,216.6        61.9
ade_aes          840.3        75.8      1,220.5        84.1
=========  ===========  ==========  ===========  ==========

Every figure of both tables was measured by one call of ``make pnr
BLOCK=cte``, with the settings of section 2, three units at a time and one
thread for each tool (``PNR_JOBS=3``, ``PNR_THREADS=1``). In that RTL
``ade_ctl`` uses the shared register port and completion queue
(``rtl/common/ade_axil_port.sv``, ``rtl/common/ade_cplq.sv``), and the
S-box, MixColumns and GHASH multiplier lie in ``rtl/common``. The seven
units took 48 minutes and the call 52 minutes with the gate-level checks of
section 5, on a machine shared with other runs. All seven units pass. The
time of each equivalence check is the wall time that the checker reports.

Only the ``ade_ctl`` row differs from release 1.0, where the unit had
16,540 cells and a worst setup slack of 314.7 ps at the slow corner. The
other six rows are the same as in release 1.0 to the last digit.

3.1 Pin Access of fakeregfile_128x64
------------------------------------

With the RAM wrapper of the first run, ``ade_lz4c`` held 13
``fakeregfile_128x64`` macros and detailed routing ended with 634 violations,
all but one within 0.3 um of the pin column of such a macro. The cause is the
macro's LEF. Its M4 power rails begin 0.024 um from the pin column, closer
than the 0.025 um end-of-line spacing of M4, and 105 of its 210 signal pins
lie within 0.04 um of a rail, so a wire that ends on such a pin breaks the
rule wherever the macro is placed. A halo of 10 um with 30 % utilization gave
1,174 violations. The 64x64 and 32x46 register files keep their rails
0.072 um from the pins and route clean, so the 1R1W RAM wrapper
(``rtl/common/ade_ram_1r1w.sv``) now tiles from those two shapes only. At the
min build every macro of ``ade_lz4c`` is then a ``fakeregfile_32x46``.

3.2 Hold Buffers
----------------

The cells after synthesis and the hold buffers that repair inserted, summed
over the repair after the clock tree and the one after global routing, are
listed in the following table. The figures before were measured with the
earlier constraints, in which the 50 ps uncertainty applied to
hold as well as setup, the minimum input delay (104 ps) was timed against an
ideal clock while the registers saw the insertion delay of the tree, and a
second hold repair after the clock tree raised the buffer budget to 60 %.

=========  ===============  ============  ============
Unit       After synthesis  Hold, before  Hold, now
=========  ===============  ============  ============
ade_ctl             13,675         8,090           909
ade_obuf             9,910         7,063           920
ade_ghash           46,414         8,997           857
ade_pack            33,242        31,262         4,484
ade_lz4d            56,422        23,673         3,486
ade_lz4c            88,110    not listed        10,275
ade_aes            157,568        53,345         9,660
=========  ===============  ============  ============

Hold buffers now add 1.8 % to 13.5 % to the cells of each unit, and the
second repair is no longer used. Before the repair after the clock tree, the
worst hold slack of each unit lay between -9.9 ps (``ade_lz4c``, at a
macro data pin) and +9.4 ps (``ade_lz4d``), so nearly all of the buffers
that remain close the 25 ps hold margin of section 2. The figures of the
last column come from the ``make pnr`` call of section 3. The ``ade_ctl``
row before is that of its release 1.0 RTL, with 13,548 cells after
synthesis.

4 Unknown Values in the Equivalence Check
=========================================

The reference of the equivalence check is the RTL as written, and synthesis
lists every x that it contains. Such an x is the default arm that the RTL
reader gives an if chain or case statement whose branches do not cover every
input. When the list names an x, ``tools/pnr.sh`` runs the check with x as a
don't-care, which means that wherever the RTL yields x, the netlist may hold
any value there and still pass. This is the meaning that synthesis gives x.
It hides a difference only if such an x can reach a register or an output in
operation, and then the RTL simulation would carry the x there as well.

Without the option the check requires the netlist to match for every value
that each x could take, which is stronger. ``tools/pnr.sh`` runs this free
form whenever the list names no x, which is the case for ``ade_pack``. The
reference of every other unit names an x, and each was also checked in the
free form on the routed netlist of the release call of section 3, from the
job file of that call with only that setting changed. The results are listed
in the following table.

=========  ===============  ==========  =========
Unit       Origin of the x  Don't-care  Free x
=========  ===============  ==========  =========
ade_ctl    Default arms     pass        pass
ade_obuf   Default arms     pass        pass
ade_ghash  Default arms     pass        pass
ade_pack   None             not run     pass
ade_lz4d   Default arms     pass        pass
ade_lz4c   Default arms     pass        pass
ade_aes    Default arms     pass        pass
=========  ===============  ==========  =========

The ``ade_ctl`` row comes from the routed netlist of the ``make pnr
BLOCK=cte`` call of section 3, in the same way, and the free form passed in
34 s. In ``ade_lz4d`` every default arm sits behind a multiplexer whose
select implies one of its branches, so none of these values is reached.

The reference of ``ade_pack`` is free of x for three reasons. A flop FIFO
(``rtl/common/ade_fifo.sv``) whose depth is not a power of two reads zero at
the indices past its last entry, so the two 48-entry FIFOs of the sequence
buffer no longer read past their array. The literal bytes of
``ade_pack_form`` are selected by a shift, because synthesis cut the index
read that stood there to the bytes it could reach and left x above them. The
two steps of the output phase state in ``ade_pack_sched`` share one branch,
which leaves no arm without a value. The shift and the joined branch give the
same values as before in every state, and the FIFO differs only at indices
that its pointers never reach.

The free form of ``ade_pack`` then passed in ``make pnr``. Before these
changes it had ended after 17 minutes with neither a proof nor a run in which
the two designs part (exit 2), and a second run from reset (``rst_n`` low for
2 cycles) ended the same way after 25 minutes.

An earlier failure of ``ade_lz4d`` at output ``lz4d_ctl_cpl[17]`` came from a
revision of ``rtl/lz4d/ade_lz4d.sv`` before its release-error hold, and was
not seen again. The ``ade_lz4c`` row is the third layout of section 3.1.

5 Gate-Level Checks
===================

The top level is synthesized whole from the min build (406,532 cells with
macros, 73,159 of them registers) and simulated without delays, with the
cell models of the PDK and the macro models of ``rtl/common/macros``. The
results are listed in the following table.

======================================  ==========================================  ========
Check                                   Method                                      Result
======================================  ==========================================  ========
Top-level test on the netlist           ``seal_smoke``, seed 12, top testbench      Pass
Reset from unknown state                ``dv/gate/ade_gate_reset_tb.sv``            Pass
======================================  ==========================================  ========

The reset check starts every register and macro word as unknown, holds
``rst_n`` low for 8 cycles and then requires the 12 control outputs (every
``valid`` and ``ready``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq``) to
be known in each of the 64 cycles after release. The same testbench without
the reset sees all 12 unknown, so the check does not pass by default. Both
checks ran in the ``make pnr BLOCK=cte`` call of section 3. In the test the
netlist took 15 packets in 1,649 cycles and gave 15 completions (14 OK and
one LENGTH), and the testbench found no error.

6 Default Build
===============

At the min build the memories of the block are a few small register files,
so the open buffer and the compressor, which hold its largest memories, are
also laid out at the default build (``rtl/build_default.f``: 64 contexts,
16 KiB records, a 4,096-entry hash table). They use the configuration and
constraints of section 1 and pass on the same terms. ``make pnr-default
BLOCK=cte`` runs the two units one after the other and prints their summaries, and
``make pnr`` does not call it. ``UNIT`` picks one of the two, and the results
go to ``build/pnr/default`` (``PNR_DEFAULT_DIR``).

The macros of the two units at the default build are listed in the
following table.

=========  ==============  ====================  ==================  ======
Unit       Memory          Words x bits          Macro               Macros
=========  ==============  ====================  ==================  ======
ade_obuf   Open buffers    2 x 1,024 x 128       fakeram7_256x32         32
ade_lz4c   History         2 x 4 x 512 x 64      fakeregfile_64x64       64
ade_lz4c   Sequence FIFO   2,048 x 47            fakeregfile_64x64       32
ade_lz4c   Hash table      8 x 512 x 46          fakeregfile_32x46      128
ade_lz4c   Literal queues  2 x 1,032 x 68        fakeregfile_32x46      132
=========  ==============  ====================  ==================  ======

The results are listed in the following table, in the form of section 3.
Every signal net is routed.

=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit         Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_obuf    13,579      32    13,277   14,972    0     699.1     56.6   1,218.3     18.9  pass, 15 s
ade_lz4c    87,889     356    59,122  103,712    0     132.8     56.3   1,001.9     13.8  pass, 80 s
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset slacks, the size after synthesis (macros included), the hold
buffers and the die of each run are listed in the following table, in ps and
um.

=========  ===========  ==========  ===========  ==========  ===============  ============  =========
Unit       WC recovery  WC removal  BC recovery  BC removal  After synthesis  Hold buffers  Die
=========  ===========  ==========  ===========  ==========  ===============  ============  =========
ade_obuf       1,241.1       163.4      1,426.8       116.1           10,719           758  184 x 184
ade_lz4c         758.2       241.7      1,198.4       158.5           53,262         2,786  380 x 380
=========  ===========  ==========  ===========  ==========  ===============  ============  =========

Every figure was measured by one call of ``make pnr-default BLOCK=cte`` on
the RTL of section 3, with the constraints of section 2.1 and three threads
for each tool (``PNR_THREADS=3``). The call took 17 minutes with synthesis
and the equivalence checks, and both units pass. The figures are the same as
those of release 1.0, where ``ade_lz4c`` was run again alone after the
compressor's intake began to clear the IV of a zeroized context. A first
call with the earlier constraints of section 3.2 also passed, with 10,706
and 28,966 hold buffers.

As at the min build, the reference of each unit names an x from default
arms, so the target checks it with x as a don't-care (section 4). The
stronger form with free x was also run on the routed netlists of the same
call, from its job files with only that setting changed, and proved
``ade_obuf`` equal in 13 s and ``ade_lz4c`` in 113 s.

6.1 Timing of the Compressor
----------------------------

In the first call, with the earlier constraints, the worst setup path of
``ade_lz4c`` at the slow corner (120.6 ps) ran from the held job
(``u_seal_in.held_job_q``) through the input ready to the enable of the beat
register (``u_seal_in.beat_data_q``) and passed 36 hold buffers. A timing run
on that routed netlist at the slow corner found each of them on the worst
hold path of an input port (``seal_in_tdata`` or ``ctl_all_seal_slot``) whose
nets the register path shares. With the port hold model of section 2.1 the
unit takes 2,786 hold buffers instead of 28,966, and its worst setup slack is
132.8 ps. The paths of the release run were not traced in the same way.

On the revision before the intake IV change, ``make synth UNIT=ade_lz4c``
gave a layout estimate of +6.2 ps and a worst slack of -1,953 ps for the
netlist as written. The worst netlist paths start
at the emitter's sequence register (``u_emit.seq_push_data_q``), where one
inverter drives 35 loads without buffers at a slew of about 2.5 ns, and end
at its cost register (``u_emit.cost_q``). The tightest paths of the estimate
run from the window register of the hash (``u_hash.hold_data_q``) into its
multipliers. Buffering in layout closes all of them with the margin of the
table above, so the RTL was not changed for them.

7 Not Run
=========

The following were not run.

- A layout of the whole block at either build, or of the five other units at
  the default build.
- The gate-level checks of section 5 at the default build.
- A design rule check of the GDS outside the router, and LVS.
- Gate-level simulation of the routed netlists, which the equivalence check
  covers instead.

8 DEFLATE Engine
================

The DEFLATE engine is laid out in the same way as the record engine, unit by
unit, with the configuration of section 2 and the constraints of section 2.1.
Its top at the min build is 429,176 cells after synthesis, so each of its
seven units is synthesized alone from the min build
(``rtl/build_dfl_min.f``: a 1,024-entry hash table, 4 KiB blocks and 4 KiB
histories in both directions) and taken through the router. The encoder and
the decoder keep the borders of their parts in synthesis, for the checks of
section 8.2. A unit passes on the terms of section 1.

``make pnr`` lays out both blocks, and ``BLOCK`` limits it to one of them
(``make pnr BLOCK=dfl``). The DEFLATE results go to ``build/pnr/dfl``, and
those of the record engine stay in ``build/pnr``. ``UNIT`` names one unit of
either block and skips the gate-level checks. The longest layouts of the
block start first, so that the short ones fill in behind them.

8.1 Results
-----------

The figures of each unit are listed in the following table, in the form of
section 3. The equivalence time of ``ade_dfl_enc`` and ``ade_dfl_dec`` is
the sum of their checks by parts (section 8.2).

=============  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit             Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=============  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_dfl_ctl     17,132       0     2,423   17,282    0     438.6     77.4   1,099.9     24.7  pass, 30 s
ade_dfl_match   34,907      24    10,448   37,280    0     265.8     69.5     971.8     21.0  pass, 64 s
ade_dfl_blk     69,939      50    16,227   74,491    0     767.6     54.6     953.7     23.7  pass, 68 s
ade_dfl_tree    94,369       0    13,286   98,766    0     383.9     70.3   1,139.4     24.0  pass
ade_dfl_enc    158,382       0    21,614  157,831    0     817.7     62.2   1,241.2     20.1  pass, 1,928 s
ade_dfl_dec    122,739       0    17,991  122,011    0     522.7     59.9   1,173.9     24.4  pass, 797 s
ade_dfl_copy     9,175       8     3,090    9,734    0     598.0     67.5   1,291.5     24.3  pass, 12 s
=============  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset slacks in ps, the cells after synthesis (macros included), the hold
buffers of both repairs and the die of each unit in um are listed in the
following table.

=============  ===========  ==========  ===========  ==========  ===============  ============  =========
Unit           WC recovery  WC removal  BC recovery  BC removal  After synthesis  Hold buffers  Die
=============  ===========  ==========  ===========  ==========  ===============  ============  =========
ade_dfl_ctl        1,288.6       138.8      1,471.5       105.7           14,620         1,216  78 x 78
ade_dfl_match      1,093.6       104.1      1,364.6        94.9           27,709         3,040  161 x 161
ade_dfl_blk          862.7       123.9      1,208.0       109.0           57,377           120  200 x 200
ade_dfl_tree         678.4       169.2      1,160.7       122.8           85,222           553  181 x 181
ade_dfl_enc        1,248.4        62.2      1,447.2        68.2          142,661         7,643  229 x 229
ade_dfl_dec        1,011.5       213.9      1,329.0       140.2          113,783           582  211 x 211
ade_dfl_copy       1,279.6        67.5      1,448.5        73.6            7,549           482  90 x 90
=============  ===========  ==========  ===========  ==========  ===============  ============  =========

Every figure of both tables except those of ``ade_dfl_tree`` was measured
by one call of ``make pnr BLOCK=dfl``, three units at a time and one thread for each tool
(``PNR_JOBS=3``, ``PNR_THREADS=1``), on a machine shared with other runs.
The seven units took 33 minutes and the call 37 minutes with the gate-level
checks of section 8.4. Every unit is routed with
no unrouted net and no violation, no slack is negative at either corner and
every equivalence check passes, so all seven units pass, and so does the
call. The tree builder changed after that call, and the figures of
``ade_dfl_tree`` come from ``make pnr BLOCK=dfl UNIT=ade_dfl_tree`` on its
current RTL, with four threads, which took 23 minutes and passed in the
same terms.

The rows of ``ade_dfl_ctl``, ``ade_dfl_match``, ``ade_dfl_blk`` and
``ade_dfl_copy`` are the same as in release 1.0.
``ade_dfl_enc`` and ``ade_dfl_dec`` are now synthesized with the borders of
their parts kept (section 8.2), so nothing is optimized across them. The
decoder grows from 108,244 to 113,783 cells after synthesis, while its hold
buffers fall from 10,991 to 582 and its worst setup slack at the slow corner
from 574.0 ps to 522.7 ps. The encoder falls from 145,520 to 142,661 cells
after synthesis and from 7,806 to 7,643 hold buffers, and its worst setup
slack at the slow corner rises from 801.6 ps to 817.7 ps.

8.2 Equivalence by Parts
------------------------

In release 1.0 the check of the whole routed netlist gave no answer within
1,800 s for ``ade_dfl_enc`` and ``ade_dfl_dec``. For the encoder all 33,082
compare points stayed open, and a check of its netlist before layout ended
the same way, while its bit packer alone was proved in 57 s. Both units are
therefore checked by parts, which ``pnr/parts.txt`` lists. Synthesis keeps
the ports of each part, so that no logic moves across them, and leaves out
the rewrites that are hardest to prove without the hints that synthesis
writes, because those hints describe the unit flat and do not guide the
check of one part. The routed netlist is then covered by three kinds of
check:

- the top module of the unit against its RTL, with every part a black box
  compared at its pins,
- each part module of the synthesized netlist against the RTL of that part,
  with the parameters of its instance,
- the routed netlist against the synthesized one, which differ only in
  buffers, sizes and hold cells.

The first two run beside the layout. Each check has a budget of 3,600 s,
and the unit passes only when all of them pass. ``tools/README.rst``
describes the steps. The checks of the call of section 8.1 are listed in the
following table, with the cells of each module after synthesis, the form in
which x of the reference is taken (section 8.3) and the wall time in s.

=============  ==================================  =======  ==========  ======  ======
Unit           Check                                 Cells  x           Result  Time s
=============  ==================================  =======  ==========  ======  ======
ade_dfl_enc    Top, parts as black boxes            11,903  Don't-care  pass        14
ade_dfl_enc    ``ade_dfl_enc_gen``                   3,455  Don't-care  pass         2
ade_dfl_enc    ``ade_dfl_enc_sym``                 124,230  Free        pass     1,889
ade_dfl_enc    ``ade_dfl_enc_pack``                  3,073  Don't-care  pass         5
ade_dfl_enc    Routed against synthesized                   Free        pass        18
ade_dfl_dec    Top, parts as black boxes                 2  Free        pass         4
ade_dfl_dec    ``ade_dfl_dec_in``                      785  Free        pass         3
ade_dfl_dec    ``ade_dfl_dec_loop``                 90,585  Don't-care  pass       740
ade_dfl_dec    ``ade_dfl_dec_build``, literals      11,143  Free        pass         8
ade_dfl_dec    ``ade_dfl_dec_build``, distances      5,598  Free        pass         5
ade_dfl_dec    ``ade_dfl_dec_tok``                   2,464  Free        pass         5
ade_dfl_dec    ``ade_dfl_dec_lens``                  2,308  Free        pass        13
ade_dfl_dec    ``ade_dfl_dec_seq``                     898  Free        pass         3
ade_dfl_dec    Routed against synthesized                   Free        pass        16
=============  ==================================  =======  ==========  ======  ======

The top of the encoder holds the FIFOs between its parts, and that of the
decoder holds its wiring and two cells. The two instances of ``ade_dfl_dec_build`` (288
literal and length symbols and 32 distance symbols) are two variants of the
module, each checked with its own parameters.

Before the hardest rewrites were left out, the same parts were checked on a
netlist synthesized with the borders kept and every rewrite allowed. All
passed but two, which ended without an answer after 900 s:
``ade_dfl_dec_loop`` with 166 compare points open, the first of them at its
128-bit window register (``win_q``), and ``ade_dfl_enc_sym`` with 124 open,
the first at the literal lengths of its third stage (``s3_lit_len_q``). Hints from a
synthesis of either part alone, whose netlist differs from the part in the
unit, left more points open (23,022 and 27,935 after 1,200 s).
With the rewrites left out, ``ade_dfl_dec_loop`` was proved in 879 s and
``ade_dfl_enc_sym`` in 1,259 s with two threads, on the same netlists as
``make pnr`` synthesizes.

8.3 Unknown Values in the Equivalence Check
-------------------------------------------

As in section 4, synthesis lists every x of each reference, and a check
whose reference names an x takes it as a don't-care. The references of
``ade_dfl_blk`` and ``ade_dfl_copy`` name none. Each other reference of a
whole unit names x from default arms. Of the references by parts, the top
of ``ade_dfl_enc``, its operation generator and its bit packer name x from
default arms, and the
symbol loop of ``ade_dfl_dec`` from a read past the end of an array, which
the reference of release 1.0 placed at its secondary length table
(``u_loop.ll_sec_q``). The free form was also run on the netlists of
section 8.1, from the job file of each such check with only that setting
changed. The results are listed in the following table.

=============  ====================  ==========  =========
Unit           Origin of the x       Don't-care  Free x
=============  ====================  ==========  =========
ade_dfl_ctl    Default arms          pass        pass
ade_dfl_match  Default arms          pass        pass
ade_dfl_blk    None                  not run     pass
ade_dfl_tree   Default arms          pass        pass
ade_dfl_enc    Default arms          pass        pass
ade_dfl_dec    Array                 pass        pass
ade_dfl_copy   None                  not run     pass
=============  ====================  ==========  =========

For ``ade_dfl_enc`` and ``ade_dfl_dec`` the columns give the result of all
their checks by parts, each in that form. The checks that ``make pnr``
already runs with free x needed no second run. In the free form the symbol loop of
the decoder was proved in 429 s, and the top, the operation generator and
the bit packer of the encoder in 10 s together.

8.4 Gate-Level Checks
---------------------

The DEFLATE top is synthesized whole from the min build (433,389 cells
with macros, 94,530 of them registers) and simulated without delays, as in
section 5. The results are listed in the following table.

======================================  ==========================================  ========
Check                                   Method                                      Result
======================================  ==========================================  ========
Top-level test on the netlist           ``dfl_param_roundtrip``, seed 340           Pass
Reset from unknown state                ``dv/gate/ade_dfl_gate_reset_tb.sv``        Pass
======================================  ==========================================  ========

``dfl_param_roundtrip`` is the min-build test that runs both directions, with
12 compress jobs and 12 decompress jobs of zlib streams under backpressure.
In the test the netlist compressed and decompressed 24 jobs in 23,645 cycles.
The model predicted a DISTANCE status for one decompress job, whose stream
refers further back than the 4 KiB history of the min build, and the netlist
reported it.

The reset check holds ``rst_n`` low for 8 cycles from an unknown state and
then requires the 11 control outputs (every ``valid`` and ``ready``,
``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq``) to be known in each of the
64 cycles after release. With ``rst_n`` unknown for one cycle and then high,
the same testbench saw the outputs unknown in all 64 cycles.

Both checks ran in the call of section 8.1, and the top synthesized there
had the same size as in release 1.0. They took 4 minutes of the call. After
the tree builder changed, both ran again on the current RTL
(``tools/pnr_gate.sh``, the recipe that ``make pnr`` calls), in 9 minutes,
and passed. In that run ``dfl_param_roundtrip`` took 23,645 cycles.

8.5 Default Build
-----------------

At the min build the block stores and histories are a few register files, so
the units that hold the largest memories are also laid out at the default
build (``rtl/build_dfl_default.f``: an 8,192-entry hash table, 16 KiB blocks
and 32 KiB histories). ``make pnr-default BLOCK=dfl`` lays out the matcher,
the block buffers and the copy engine one after the other, with the
configuration and constraints of section 1, and ``make pnr-default`` runs
the units of both blocks. The results go to ``build/pnr/default/dfl``.

The macros of the three units at the default build, as synthesis mapped them,
are listed in the following table.

=============  ===============  =======================  ==================  ======
Unit           Memory           Words x bits             Macro               Macros
=============  ===============  =======================  ==================  ======
ade_dfl_match  History          4 x 1,024 x 64           fakeregfile_64x64       64
ade_dfl_match  Hash table       8 x 1,024 x 48           fakeregfile_64x64      128
ade_dfl_blk    Byte stores      2 x 2,048 x 64           fakeregfile_64x64       64
ade_dfl_blk    Sequence stores  2 x 2,049 entries        fakeregfile_32x46      130
ade_dfl_copy   History          2 x 2,048 x 64           fakeregfile_64x64       64
=============  ===============  =======================  ==================  ======

The results are listed in the following table, in the form of section 3.
Every signal net is routed.

=============  ======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit            Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=============  ======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_dfl_match  94,073     192    57,218  105,678    0     204.6     48.7     939.1     12.7  pass
ade_dfl_blk    94,681     194    39,843  106,852    0     674.0     29.7     970.0     24.4  pass
ade_dfl_copy   17,285      64    16,857   21,283    0     424.2     66.2   1,259.6     23.9  pass
=============  ======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset slacks in ps, the cells after synthesis (macros included), the hold
buffers and the die in um are listed in the following table.

=============  ===========  ==========  ===========  ==========  ===============  ============  =========
Unit           WC recovery  WC removal  BC recovery  BC removal  After synthesis  Hold buffers  Die
=============  ===========  ==========  ===========  ==========  ===============  ============  =========
ade_dfl_match        498.3       279.5      1,071.9       178.0           60,824         6,056  374 x 374
ade_dfl_blk          827.7       116.7      1,231.9       101.6           69,236           854  312 x 312
ade_dfl_copy       1,352.8        66.2      1,482.4        76.0            9,744           350  206 x 206
=============  ===========  ==========  ===========  ==========  ===============  ============  =========

All three units pass. The references of ``ade_dfl_blk`` and
``ade_dfl_copy`` name no x, so both were checked with free x, and that of
``ade_dfl_match`` names x from default arms, so it was checked with x as a
don't-care. The rows of ``ade_dfl_blk`` and ``ade_dfl_copy`` come from a
run of ``tools/pnr.sh`` for each unit alone at the default build, which is
the command that ``make pnr-default BLOCK=dfl UNIT=...`` runs, with one
thread (``PNR_THREADS=1``), on the RTL of section 8.1. ``ade_dfl_blk`` took
54 minutes and ``ade_dfl_copy`` 17 minutes. The row of ``ade_dfl_match``
comes from ``make pnr-default BLOCK=dfl UNIT=ade_dfl_match`` with three
threads on the same RTL, and took 8 minutes.

8.6 Not Run
-----------

The following were not run for the DEFLATE engine.

- A layout of the whole block at either build, or of ``ade_dfl_ctl``,
  ``ade_dfl_tree``, ``ade_dfl_enc`` and ``ade_dfl_dec`` at the default
  build.
- A check of the whole routed netlist of ``ade_dfl_enc`` or
  ``ade_dfl_dec`` against its RTL in one job, which section 8.2 replaces.
- The gate-level checks of section 8.4 at the default build.
- A design rule check of the GDS outside the router, and LVS.
