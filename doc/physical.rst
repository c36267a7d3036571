===============
Physical Design
===============

1 Layout Flow
=============

Every unit is laid out alone, because the whole block at the min build is
about 406,000 cells after synthesis, far past the 40,000 at which the whole
block can still be laid out at once. Each unit is synthesized on its own from
the min build (``rtl/build_min.f``: 4 contexts, 1 KiB records, a 1,024-entry
hash table), and the router takes that netlist through floorplan, placement,
clock tree, global and detailed routing under the stock
OpenROAD-flow-scripts. All units share one configuration (``pnr/config.mk``)
and the constraints of ``syn/ade_cte.sdc``: a single clock of 2,083 ps
(480 MHz) with separate minimum and maximum delays on every port. The tools
that run each step are listed in ``tools/README.rst``.

``make pnr`` runs every unit, three at a time (``PNR_JOBS``), and then the
gate-level checks of section 4. ``make pnr UNIT=ade_obuf`` runs one unit and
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
fillers. Slacks are worst negative slacks in ps at the slow (WC) and fast (BC)
corners after routing, with extracted parasitics. Every total negative slack
is zero where the worst slack is positive.

=========  ======  ======  ========  ======  ===  ========  =======  ========  =======  ============
Unit        Cells  Macros  Area um2    Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=========  ======  ======  ========  ======  ===  ========  =======  ========  =======  ============
ade_ctl    23,790       0     2,953  24,271    0     289.2     53.1     983.1     23.7  pass
ade_obuf   18,746       4     3,879  19,329    0     697.9     49.1   1,167.8     20.0  pass
ade_ghash  61,536       0     7,465  61,992    0     804.0     89.3   1,016.2     20.9  pass
ade_pack   67,269       8     9,166  68,378    0      62.9     74.7     743.3     18.1  not finished
ade_lz4d   75,843       0     9,684  75,921    0     168.5     70.5   1,066.1      7.8  fail
ade_lz4c        -      13         -       -  673         -        -         -        -  not run
ade_aes         -       0         -       -    -         -        -         -        -  not finished
=========  ======  ======  ========  ======  ===  ========  =======  ========  =======  ============

Every figure was measured by the per-unit step of ``make pnr``
(``tools/pnr.sh``). The rows of ``ade_ctl``, ``ade_obuf`` and ``ade_pack`` come
from the settings of section 2. ``ade_ghash`` ran before ``pnr/hold.tcl`` was
added, and ``ade_lz4d`` also before the hold margin was raised from 10 ps to
25 ps, so both are to be run again with the current settings.

The units that do not pass are these.

- ``ade_lz4d``: the equivalence check found a difference at output
  ``lz4d_ctl_cpl[17]`` in cycle 16. The RTL of this unit assigns x, which the
  netlist may fill with any value, so the check is now run with x as a
  don't-care, and that run had not finished.
- ``ade_lz4c``: detailed routing ended with 673 violations (148 shorts, 319
  metal spacing, 115 end-of-line keep-out, 63 end-of-line spacing, 20 corner
  spacing, 8 cut spacing) among its 13 ``fakeregfile_128x64`` macros, so no
  parasitics were extracted and no routed timing exists. After global routing
  the estimated worst setup slack was 116 ps at the slow corner. A lower
  utilization or a wider macro halo is to be tried.
- ``ade_pack``: timing, routing and DRC pass, and its equivalence check had not
  finished.
- ``ade_aes``: the layout of its 157,568 cells had not finished.

Hold repair inserts many delay buffers (about 28,000 in ``ade_pack``), because
the constraints apply the 50 ps clock uncertainty to hold as well as setup and
time the minimum input delay (104 ps) against a clock that reaches the
registers 200 ps to 300 ps after the tree is built. Before ``pnr/hold.tcl``,
``ade_pack`` missed hold by 181 ps at the slow corner on paths from its input
ports.

4 Gate-Level Checks
===================

The top level is synthesized whole from the min build (406,032 cells with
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

5 Not Run
=========

The following were not run.

- A layout of the whole block, or of any unit at the default build.
- ``ade_lz4c`` and ``ade_aes`` to the end of the flow (section 3).
- A complete ``make pnr`` in one call. Each unit and each gate-level check was
  run by the same scripts that the target calls.
- A design rule check of the GDS outside the router, and LVS.
- Gate-level simulation of the routed netlists, which the equivalence check
  covers instead.
