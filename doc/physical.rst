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
netlist equal to the RTL. A slack that the results do not hold counts as a
failure. The target fails when any unit does not pass.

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
ade_ctl     16,540       0     2,333   17,038    0     314.7     73.0     915.1     23.6  pass
ade_obuf    12,571       4     3,315   13,205    0     794.2     70.0   1,226.4     21.2  pass
ade_ghash   53,121       0     6,740   53,668    0     900.4     60.0   1,062.7     23.1  pass
ade_pack    40,606       8     6,713   41,723    0     203.6     48.5     718.3     21.8  pass
ade_lz4d    63,378       0     8,538   63,456    0     186.6     74.1   1,003.4     23.9  pass
ade_lz4c   108,057      48    19,578  110,266    0     322.3     64.5   1,037.9     21.0  pass
ade_aes    178,403       0    21,667  178,324    0     593.5     43.4     945.4     15.7  pass
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset recovery and removal slacks of each unit are listed in the
following table, in ps after routing. Each is the worst path from ``rst_n``
to an asynchronous pin of a register.

=========  ===========  ==========  ===========  ==========
Unit       WC recovery  WC removal  BC recovery  BC removal
=========  ===========  ==========  ===========  ==========
ade_ctl        1,125.7       120.3      1,374.9        99.4
ade_obuf       1,163.2       169.0      1,387.7       127.2
ade_ghash      1,064.8       151.1      1,345.6       117.9
ade_pack       1,242.8        90.8      1,434.4        83.1
ade_lz4d       1,292.8       104.7      1,454.1        90.4
ade_lz4c         788.9        65.1      1,216.6        61.9
ade_aes          840.3        75.8      1,220.5        84.1
=========  ===========  ==========  ===========  ==========

Every figure of both tables was measured by one call of the whole ``make
pnr`` for release 1.0, with the settings of section 2, three units at a
time and two threads for each tool (``PNR_JOBS=3``, ``PNR_THREADS=2``). The
call took 15 minutes with the gate-level checks of section 5. All seven units
pass.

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
ade_ctl             13,548         8,090           802
ade_obuf             9,910         7,063           920
ade_ghash           46,414         8,997           857
ade_pack            33,242        31,262         4,484
ade_lz4d            56,422        23,673         3,486
ade_lz4c            88,110    not listed        10,275
ade_aes            157,568        53,345         9,660
=========  ===============  ============  ============

Hold buffers now add 1.8 % to 13.5 % to the cells of each unit, and the
second repair is no longer used. Before the repair after the clock tree, the
worst hold slack of each unit lay between -8.7 ps (``ade_obuf``, at a
macro data pin) and +10.6 ps (``ade_ctl``), so nearly all of the buffers
that remain close the 25 ps hold margin of section 2. The figures come from
the same ``make pnr`` runs as section 3.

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

In ``ade_lz4d`` every default arm sits behind a multiplexer whose select
implies one of its branches, so none of these values is reached.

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

The top level is synthesized whole from the min build (404,890 cells with
macros, 73,159 of them registers) and simulated without delays, with the cell models of the PDK and the
macro models of ``rtl/common/macros``. The results are listed in the
following table.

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
checks ran in the release call of ``make pnr`` of section 3.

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
ade_obuf    13,579      32    13,277   14,972    0     699.1     56.6   1,218.3     18.9  pass
ade_lz4c    87,889     356    59,122  103,712    0     132.8     56.3   1,001.9     13.8  pass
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

Every figure was measured by ``make pnr-default`` for release 1.0, with the
constraints of section 2.1. The ``ade_obuf`` row comes from one call of the
whole target (``PNR_THREADS=3``, 15 minutes with synthesis and the
equivalence checks). The ``ade_lz4c`` row comes from ``make pnr-default
UNIT=ade_lz4c`` (``PNR_THREADS=2``, 9 minutes), run again after the
compressor's intake began to clear the IV of a zeroized context. Both units
pass. A first call with the earlier constraints of section 3.2 also passed,
with 10,706 and 28,966 hold buffers.

As at the min build, the reference of each unit names an x from default
arms, so the target checks it with x as a don't-care (section 4). The
stronger form with free x was also run on the same routed netlists, from the
job files of that run with only that setting changed, and proved both units
equal (7 s for ``ade_obuf`` and 65 s for ``ade_lz4c``).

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
histories in both directions) and taken through the router. A unit passes on
the terms of section 1.

``make pnr`` lays out both blocks, and ``BLOCK`` limits it to one of them
(``make pnr BLOCK=dfl``). The DEFLATE results go to ``build/pnr/dfl``, and
those of the record engine stay in ``build/pnr``. ``UNIT`` names one unit of
either block and skips the gate-level checks. The longest layouts of the
block start first, so that the short ones fill in behind them.

8.1 Results
-----------

The figures of each unit are listed in the following table, in the form of
section 3.

=============  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit             Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=============  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_dfl_ctl     17,132       0     2,423   17,282    0     438.6     77.4   1,099.9     24.7  pass
ade_dfl_match   34,907      24    10,448   37,280    0     265.8     69.5     971.8     21.0  pass
ade_dfl_blk     69,939      50    16,227   74,491    0     767.6     54.6     953.7     23.7  pass
ade_dfl_tree    94,369       0    13,286   98,766    0     383.9     70.3   1,139.4     24.0  pass
ade_dfl_enc    161,390       0    21,966  160,295    0     801.6     62.7   1,241.4     23.3  exit 2
ade_dfl_dec    127,207       0    18,416  126,495    0     574.0     71.1   1,249.8     23.3  exit 2
ade_dfl_copy     9,175       8     3,090    9,734    0     598.0     67.5   1,291.5     24.3  pass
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
ade_dfl_enc        1,284.3        62.7      1,458.3        67.7          145,520         7,806  231 x 231
ade_dfl_dec        1,015.2       165.4      1,326.3       116.2          108,244        10,991  209 x 209
ade_dfl_copy       1,279.6        67.5      1,448.5        73.6            7,549           482  90 x 90
=============  ===========  ==========  ===========  ==========  ===============  ============  =========

Every figure of both tables except those of ``ade_dfl_tree`` was measured
by one call of ``make pnr BLOCK=dfl`` on the RTL for release 1.0, two units
at a time and two threads for each tool (``PNR_JOBS=2``, ``PNR_THREADS=2``).
The seven units took 70 minutes, of which ``ade_dfl_enc`` and
``ade_dfl_dec`` spent 30 minutes each in the equivalence check.
``ade_dfl_enc`` took 22 minutes from synthesis to the routed layout. The
figures of ``ade_dfl_tree`` come from ``make pnr BLOCK=dfl
UNIT=ade_dfl_tree`` on its current RTL, with four threads, which took 23
minutes.

Every unit is routed with no unrouted net and no violation, and no slack is
negative at either corner. ``ade_dfl_enc`` and ``ade_dfl_dec`` do not pass,
because the equivalence check of each ended without an answer when its
budget of 1,800 s ran out (exit 2). For ``ade_dfl_enc`` all 33,082 compare
points were left open. A check of its netlist from synthesis, before layout,
ended the same way after 900 s, and a check with the registers paired one to
one after 600 s, so the layout is not the cause. Its bit packer
(``ade_dfl_enc_pack``), synthesized and checked alone, was proved equal in
57 s. For ``ade_dfl_dec`` 167 compare points were left open, and 4 with the
hints of synthesis.

8.2 Unknown Values in the Equivalence Check
-------------------------------------------

As in section 4, synthesis lists every x of each reference. The reference
of ``ade_dfl_blk`` and that of ``ade_dfl_copy`` name none, so the target
checks them with free x. Each other reference names x from default arms, and
that of ``ade_dfl_dec`` also from a read past the end of its secondary
length table (``u_loop.ll_sec_q``), so the target checks these with x as a
don't-care. The free form was also run on the routed netlists of section 8.1,
from the job file of each run with only that setting changed. The results are
listed in the following table.

=============  ====================  ==========  =========
Unit           Origin of the x       Don't-care  Free x
=============  ====================  ==========  =========
ade_dfl_ctl    Default arms          pass        pass
ade_dfl_match  Default arms          pass        pass
ade_dfl_blk    None                  not run     pass
ade_dfl_tree   Default arms          pass        pass
ade_dfl_enc    Default arms          no answer   not run
ade_dfl_dec    Default arms, array   no answer   not run
ade_dfl_copy   None                  not run     pass
=============  ====================  ==========  =========

8.3 Gate-Level Checks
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

Both checks first ran in the call of section 8.1, which took 73 minutes
with them and failed as a whole on the equivalence checks of
``ade_dfl_enc`` and ``ade_dfl_dec``. The figures above come from a second
run of the same checks on the current RTL (``tools/pnr_gate.sh``, the recipe
that ``make pnr`` calls), which took 9 minutes.

8.4 Default Build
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

8.5 Not Run
-----------

The following were not run for the DEFLATE engine.

- A layout of the whole block at either build, or of ``ade_dfl_ctl``,
  ``ade_dfl_tree``, ``ade_dfl_enc`` and ``ade_dfl_dec`` at the default
  build.
- The free form of the equivalence check for ``ade_dfl_enc`` and
  ``ade_dfl_dec``, whose checks with x as a don't-care gave no answer.
- The gate-level checks of section 8.3 at the default build.
- A design rule check of the GDS outside the router, and LVS.
