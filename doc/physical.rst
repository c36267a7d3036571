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
``syn/ade_cte.sdc``, which define a single clock of 2,083 ps (480 MHz) with
separate minimum and maximum delays on every port. The tools that run each
step are listed in ``tools/README.rst``.

``make pnr`` runs every unit, three at a time (``PNR_JOBS``), and then the
gate-level checks of section 5. ``make pnr UNIT=ade_obuf`` runs one unit and
skips them. The results go to ``build/pnr`` (``PNR_DIR``).

A unit passes when every signal net is routed, the router leaves no design
rule violation, no setup or hold slack is negative at either corner, and the
equivalence check proves the routed netlist equal to the RTL. The target
fails when any unit does not pass.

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
POST_CTS_TCL            pnr/hold.tcl                      Second hold repair with a larger buffer budget
POST_FINAL_REPORT_TCL   pnr/report.tcl                    Figures of section 3 per corner
======================  ================================  ==================================================

The hold margin is set above zero because the final timing uses parasitics
extracted from the routed wires, which can take several picoseconds from
the estimate that the last repair used.

3 Results
=========

The figures of each unit are in the following table. Cells exclude taps and
fillers, and the area is that of the cells and macros. Slacks are worst
slacks in ps at the slow (WC) and fast (BC) corners after routing, with
extracted parasitics. Every total negative slack is zero.

=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit         Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_ctl     23,784       0     2,969   24,264    0     384.4     53.1     975.4     23.4  pass
ade_obuf    18,746       4     3,879   19,329    0     697.9     49.1   1,167.8     20.0  pass
ade_ghash   61,536       0     7,465   61,992    0     804.0     89.3   1,016.2     20.9  pass
ade_pack    67,269       8     9,166   68,378    0      62.9     74.7     743.3     18.1  pass
ade_lz4d    83,535       0    10,576   83,614    0     157.5    102.0     976.9     21.7  pass
ade_lz4c   148,586      48    23,538  151,000    0     175.1     75.6     841.1     17.4  pass
ade_aes    219,998       0    25,200  219,851    0     561.3     89.6     926.7     18.7  pass
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

Every figure was measured by ``make pnr`` with the settings of section 2 and
two threads for each tool (``PNR_JOBS=2``, ``PNR_THREADS=2``). The rows of six
units come from one call of the whole target, which took 13 minutes and
failed only on ``ade_lz4c``. The row of ``ade_lz4c`` comes from ``make pnr
UNIT=ade_lz4c`` after the change of section 3.1, which alters no RAM of the
other six units at the min build. All seven units pass.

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

Hold repair adds 19 % to 95 % to the cells of each unit. The cells after
synthesis and the hold buffers inserted by repair are listed in the
following table.

=========  ===============  ============
Unit       After synthesis  Hold buffers
=========  ===============  ============
ade_ctl             13,512         8,090
ade_obuf             9,910         7,063
ade_ghash           46,414         8,997
ade_pack            33,077        31,262
ade_lz4d            56,422        23,673
ade_aes            157,568        53,345
=========  ===============  ============

The constraints apply the 50 ps clock uncertainty to hold as well as setup
and time the minimum input delay (104 ps) against a clock that reaches the
registers 200 ps to 300 ps after the tree is built. Before ``pnr/hold.tcl``,
``ade_pack`` missed hold by 181 ps at the slow corner on paths from its input
ports.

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
free form on the same routed netlist. The results are listed in the
following table.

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

The free form of ``ade_pack`` then passed in 50 seconds (``make pnr
UNIT=ade_pack``). Before these changes it had ended after 17 minutes
with neither a proof nor a run in which the two designs part (exit 2), and a
second run from reset (``rst_n`` low for 2 cycles) ended the same way after
25 minutes. The passing run laid the unit out anew (62,308 cells, worst setup
slack 105.5 ps at the slow corner), and section 3 still gives the figures of
the earlier layout.

An earlier failure of ``ade_lz4d`` at output ``lz4d_ctl_cpl[17]`` came from a
revision of ``rtl/lz4d/ade_lz4d.sv`` before its release-error hold, and was
not seen again. The ``ade_lz4c`` row is the third layout of section 3.1.

5 Gate-Level Checks
===================

The top level is synthesized whole from the min build (405,674 cells with
macros) and simulated without delays, with the cell models of the PDK and the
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
the reset sees all 12 unknown, so the check does not pass by default.

6 Not Run
=========

The following were not run.

- The gate-level checks of section 5 on a top netlist synthesized after the
  RAM wrapper change of section 3.1. They ran on the netlist before it.
- One call of the whole ``make pnr`` after that change.
- A layout of the whole block, or of any unit at the default build.
- A design rule check of the GDS outside the router, and LVS.
- Gate-level simulation of the routed netlists, which the equivalence check
  covers instead.
