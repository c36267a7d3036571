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
Input delay, minimum        0         What the driving unit's output is held to
Output delay, maximum       416.6     A fifth of the period
Output delay, minimum       0
==========================  ========  ==================================================

Because the units are laid out alone, the minimum delays must compose
between them. An output is held only to change no earlier than the clock
edge, so every input is taken as changing from the edge on, and the hold
repair of a receiving unit counts on no delay that the driving unit does not
keep. The wires between units add to the hold margin of such a path.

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
ade_ctl     18,418       0     2,492   18,894    0     204.7     69.9     936.1     22.3  pass, 48 s
ade_obuf    13,623       4     3,442   14,259    0     690.9     57.1   1,218.6     16.4  pass, 15 s
ade_ghash   54,110       0     6,815   54,657    0     776.2     68.9   1,026.1     21.8  pass, 118 s
ade_pack    43,465       8     7,008   44,226    0     240.8     56.2     753.2     18.6  pass, 35 s
ade_lz4d    63,395       0     8,554   63,518    0     190.9     75.2   1,032.6     22.1  pass, 36 s
ade_lz4c   108,976      48    19,653  111,180    0     327.2     46.0     996.4     21.4  pass, 206 s
ade_aes    179,835       0    21,785  179,756    0     588.8     46.9     947.6     16.9  pass, 154 s
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset recovery and removal slacks of each unit are listed in the
following table, in ps after routing. Each is the worst path from ``rst_n``
to an asynchronous pin of a register.

=========  ===========  ==========  ===========  ==========
Unit       WC recovery  WC removal  BC recovery  BC removal
=========  ===========  ==========  ===========  ==========
ade_ctl        1,149.4        75.3      1,393.9        22.3
ade_obuf       1,196.1        76.3      1,415.0        25.2
ade_ghash      1,069.8        70.8      1,352.3        23.2
ade_pack       1,163.6        97.0      1,393.7        39.2
ade_lz4d       1,180.8        88.0      1,397.4        28.3
ade_lz4c         879.5        93.8      1,261.8        33.4
ade_aes          848.6        77.9      1,190.7        36.3
=========  ===========  ==========  ===========  ==========

Every figure of both tables was measured by ``make pnr UNIT=...`` for each
unit, on the present RTL and with the settings and constraints of section 2.
``ade_ctl``, ``ade_lz4c``, ``ade_aes`` and ``ade_ghash`` ran four at a time
beside the DEFLATE units with one thread for each tool (``PNR_THREADS=1``),
``ade_obuf`` and ``ade_pack`` ran with two threads and ``ade_lz4d`` with
three, each on the first revision that held its own RTL as it is now. The
gate-level checks of section 5 ran once all seven were in place. Every unit is routed
with no unrouted net and no violation, no slack is negative at either
corner and every equivalence check passes, so all seven units pass. The time
of each equivalence check is the wall time that the checker reports.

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
listed in the following table.

=========  ===============  ============  ==========
Unit       After synthesis  Hold buffers  Hold share
=========  ===============  ============  ==========
ade_ctl             13,675         2,652      19.4 %
ade_obuf             9,579         2,288      23.9 %
ade_ghash           46,414         1,790       3.9 %
ade_pack            33,100         7,074      21.4 %
ade_lz4d            55,802         3,920       7.0 %
ade_lz4c            88,110        11,013      12.5 %
ade_aes            157,568        11,089       7.0 %
=========  ===============  ============  ==========

The share is the hold buffers over the cells after synthesis. The figures
come from the runs of section 3.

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
free form on the routed netlist of section 3, from the job file of its run
with only that setting changed. The results are listed in the following
table.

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

In the free form the checks took 16 s (``ade_obuf``) to 135 s
(``ade_lz4c``), and 30 s for ``ade_lz4d``. In ``ade_lz4d`` every default arm sits behind a multiplexer
whose select implies one of its branches, so none of these values is
reached.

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

The top level is synthesized whole from the min build (403,144 cells with
macros, 73,198 of them registers) and simulated without delays, with the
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
checks ran on the present RTL by ``tools/pnr_gate.sh``, the recipe that
``make pnr`` calls after the units. In the test the netlist took 15 packets
in 1,641 cycles and gave 15 completions (14 OK and one LENGTH), and the
testbench found no error.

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
ade_obuf    15,205      32    13,450   16,524    0     706.4     59.2   1,204.3     21.4  pass, 25 s
ade_lz4c    89,410     356    59,211  105,253    0     175.5     55.0   1,015.8     17.9  pass, 454 s
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset slacks, the size after synthesis (macros included), the hold
buffers and the die of each run are listed in the following table, in ps and
um.

=========  ===========  ==========  ===========  ==========  ===============  ============  =========
Unit       WC recovery  WC removal  BC recovery  BC removal  After synthesis  Hold buffers  Die
=========  ===========  ==========  ===========  ==========  ===============  ============  =========
ade_obuf         964.0       104.3      1,288.4        45.1           10,448         2,403  185 x 185
ade_lz4c         556.4       298.5      1,102.2       128.2           53,262         3,782  380 x 380
=========  ===========  ==========  ===========  ==========  ===============  ============  =========

Every figure was measured by ``make pnr-default UNIT=...`` for each unit, on
the RTL of section 3 and with the constraints of section 2.1, ``ade_lz4c``
with one thread for each tool beside the other layouts of section 3 and
``ade_obuf`` with two. Both units pass.

As at the min build, the reference of each unit names an x from default
arms, so the target checks it with x as a don't-care (section 4). The
default-build netlists were not checked again in the free form.

6.1 Timing of the Compressor
----------------------------

On the revision before the intake IV change, ``make synth UNIT=ade_lz4c``
gave a layout estimate of +6.2 ps and a worst slack of -1,953 ps for the
netlist as written. The worst netlist paths start
at the emitter's sequence register (``u_emit.seq_push_data_q``), where one
inverter drives 35 loads without buffers at a slew of about 2.5 ns, and end
at its cost register (``u_emit.cost_q``). The tightest paths of the estimate
run from the window register of the hash (``u_hash.hold_data_q``) into its
multipliers. Buffering in layout closes all of them with the margin of the
table above, so the RTL was not changed for them. The paths of the present
layouts were not traced.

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
ade_dfl_ctl     17,874       0     2,488   18,024    0     468.8     67.9   1,084.1     21.1  pass, 71 s
ade_dfl_match   35,085      24    10,461   37,456    0     237.5     61.7     955.4     19.3  pass, 242 s
ade_dfl_blk     70,364      50    16,301   75,409    0     740.5     42.8     964.4     23.6  pass, 227 s
ade_dfl_tree    94,490       0    13,297   98,887    0     384.8     73.1   1,120.4     24.2  pass, 265 s
ade_dfl_enc    157,620       0    21,698  157,069    0     664.8     58.8   1,162.1     16.4  pass, 2,268 s
ade_dfl_dec    121,922       0    17,977  121,754    0     545.4     60.5   1,150.8     22.3  pass, 1,221 s
ade_dfl_copy     9,403       8     3,108    9,952    0     510.0     71.8   1,283.5     17.8  pass, 23 s
=============  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset slacks in ps, the cells after synthesis (macros included), the hold
buffers of both repairs and the die of each unit in um are listed in the
following table.

=============  ===========  ==========  ===========  ==========  ===============  ============  =========
Unit           WC recovery  WC removal  BC recovery  BC removal  After synthesis  Hold buffers  Die
=============  ===========  ==========  ===========  ==========  ===============  ============  =========
ade_dfl_ctl        1,221.7        97.0      1,422.7        33.0           14,620         1,977  78 x 78
ade_dfl_match        867.1        79.9      1,253.7        34.1           27,709         3,330  161 x 161
ade_dfl_blk          807.1        82.1      1,169.9        28.5           57,377         1,126  200 x 200
ade_dfl_tree         662.2       108.1      1,147.5        41.5           85,222           674  181 x 181
ade_dfl_enc        1,123.0       101.2      1,383.4        31.5          142,661         8,587  229 x 229
ade_dfl_dec        1,025.8        94.3      1,336.4        35.5          113,793           957  211 x 211
ade_dfl_copy       1,198.1        71.8      1,417.0        25.6            7,560           662  90 x 90
=============  ===========  ==========  ===========  ==========  ===============  ============  =========

Every figure of both tables was measured by ``make pnr UNIT=...`` for each
unit, on the present RTL and with the constraints of section 2.1, beside
the layouts of section 3 with one thread for each tool. ``ade_dfl_dec`` and
``ade_dfl_copy`` ran on the first revision that held their present RTL.
Every unit is routed with no unrouted net and no violation, no slack is
negative at either corner and every equivalence check passes, so all seven
units pass. ``ade_dfl_enc`` and ``ade_dfl_dec`` are synthesized with the
borders of their parts kept (section 8.2), so nothing is optimized across
them.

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
describes the steps. The checks of the runs of section 8.1 are listed in the
following table, with the cells of each module after synthesis, the form in
which x of the reference is taken (section 8.3) and the wall time in s.

=============  ==================================  =======  ==========  ======  ======
Unit           Check                                 Cells  x           Result  Time s
=============  ==================================  =======  ==========  ======  ======
ade_dfl_enc    Top, parts as black boxes            11,903  Don't-care  pass         5
ade_dfl_enc    ``ade_dfl_enc_gen``                   3,455  Don't-care  pass         6
ade_dfl_enc    ``ade_dfl_enc_sym``                 124,230  Free        pass     2,230
ade_dfl_enc    ``ade_dfl_enc_pack``                  3,073  Don't-care  pass         1
ade_dfl_enc    Routed against synthesized                   Free        pass        26
ade_dfl_dec    Top, parts as black boxes                 2  Free        pass         4
ade_dfl_dec    ``ade_dfl_dec_in``                      785  Free        pass         3
ade_dfl_dec    ``ade_dfl_dec_loop``                 90,585  Don't-care  pass     1,133
ade_dfl_dec    ``ade_dfl_dec_build``, literals      11,143  Free        pass        15
ade_dfl_dec    ``ade_dfl_dec_build``, distances      5,598  Free        pass         8
ade_dfl_dec    ``ade_dfl_dec_tok``                   2,474  Free        pass         4
ade_dfl_dec    ``ade_dfl_dec_lens``                  2,308  Free        pass        32
ade_dfl_dec    ``ade_dfl_dec_seq``                     898  Free        pass         5
ade_dfl_dec    Routed against synthesized                   Free        pass        17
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
already runs with free x needed no second run. In the free form the symbol
loop of the decoder was proved in 386 s, and the top, the operation generator
and the bit packer of the encoder in 11 s together.

8.4 Gate-Level Checks
---------------------

The DEFLATE top is synthesized whole from the min build (433,565 cells
with macros, 94,531 of them registers) and simulated without delays, as in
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

Both checks ran on the present RTL by ``tools/pnr_gate.sh``, the recipe that
``make pnr`` calls after the units, once the units of section 8.1 were laid
out.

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
ade_dfl_match  92,819     192    57,092  103,985    0     152.2     42.8     904.8     17.2  pass
ade_dfl_blk    95,573     194    39,911  107,693    0     519.4     35.3     918.0      7.6  pass
ade_dfl_copy   17,041      64    16,852   21,045    0     547.1     69.6   1,296.5     22.2  pass
=============  ======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The reset slacks in ps, the cells after synthesis (macros included), the hold
buffers and the die in um are listed in the following table.

=============  ===========  ==========  ===========  ==========  ===============  ============  =========
Unit           WC recovery  WC removal  BC recovery  BC removal  After synthesis  Hold buffers  Die
=============  ===========  ==========  ===========  ==========  ===============  ============  =========
ade_dfl_match        420.2       141.8      1,031.7        55.5           60,824         6,337  374 x 374
ade_dfl_blk          759.8       115.0      1,190.7        44.7           69,236         1,507  312 x 312
ade_dfl_copy       1,030.7        71.5      1,323.7        22.2            9,758           584  206 x 206
=============  ===========  ==========  ===========  ==========  ===============  ============  =========

All three units pass. The references of ``ade_dfl_blk`` and
``ade_dfl_copy`` name no x, so both were checked with free x, and that of
``ade_dfl_match`` names x from default arms, so it was checked with x as a
don't-care. Every row comes from ``make pnr-default UNIT=...`` for each unit,
on the RTL of section 8.1 and with one thread for each tool, beside the
layouts of section 8.1.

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
