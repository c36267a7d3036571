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
lists every x that it contains. Such an x is either the default arm that the
RTL reader gives an if chain or case statement whose branches do not cover
every input, or the read of a flop FIFO past its last entry when its depth is
not a power of two. When the list names an x, ``tools/pnr.sh`` runs the check
with x as a don't-care, which means that wherever the RTL yields x, the
netlist may hold any value there and still pass. This is the meaning that
synthesis gives x. It hides a difference only if such an x can reach a
register or an output in operation, and then the RTL simulation would carry
the x there as well.

Without the option the check requires the netlist to match for every value
that each x could take, which is stronger. The reference of every unit names
an x, and each was also checked in that stronger form on the same routed
netlist. The results are listed in the following table.

=========  ========================================  ==========  =========
Unit       Origin of the x                           Don't-care  Free x
=========  ========================================  ==========  =========
ade_ctl    Default arms                              pass        pass
ade_obuf   Default arms                              pass        pass
ade_ghash  Default arms                              pass        pass
ade_pack   Default arms, read past a 48-entry FIFO   pass        no answer
ade_lz4d   Default arms                              pass        pass
ade_lz4c   Default arms                              pass        pass
ade_aes    Default arms                              pass        pass
=========  ========================================  ==========  =========

In ``ade_lz4d`` every default arm sits behind a multiplexer whose select
implies one of its branches, and the 48-entry FIFO of ``ade_pack`` wraps its
pointers at the last entry, so none of these values is reached. The free
form of ``ade_pack`` ended after 17 minutes with neither a proof nor a run in
which the two designs part (exit 2), and a second run from reset
(``rst_n`` low for 2 cycles) ended the same way after 25 minutes. Without the
don't-care the check has to show that the FIFO pointers stay below 48, which
they do from reset.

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

6 Default Build
===============

At the min build the memories of the block are a few small register files,
so the open buffer and the compressor, which hold its largest memories, are
also laid out at the default build (``rtl/build_default.f``: 64 contexts,
16 KiB records, a 4,096-entry hash table). They use the configuration and
constraints of section 1 and pass on the same terms. ``make pnr-default``
runs the two units one after the other and prints their summaries, and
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
Every signal net is routed, and the router reports no antenna violation.

=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
Unit         Cells  Macros  Area um2     Nets  DRC  WC setup  WC hold  BC setup  BC hold  Equivalence
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========
ade_obuf    23,592      32    14,158   24,926    0     355.0     78.4   1,081.0     11.3  pass
ade_lz4c   115,054     356    61,419  130,629    0     120.6     47.6     795.0      5.4  pass
=========  =======  ======  ========  =======  ===  ========  =======  ========  =======  ===========

The floorplan and the size of each run are listed in the following table.
Cells after synthesis include the macros.

=========  ===============  ============  ============  =========
Unit       After synthesis  Hold buffers  Die um        Flow time
=========  ===============  ============  ============  =========
ade_obuf            10,719        10,706  184 x 184     1.5 min
ade_lz4c            53,024        28,966  380 x 380     16 min
=========  ===============  ============  ============  =========

Every figure was measured by one call of ``make pnr-default`` with three
threads for each tool (``PNR_THREADS=3``), which took 21 minutes with
synthesis and the equivalence checks. Both units pass.

As at the min build, the reference of each unit names an x from default
arms, so the target checks it with x as a don't-care (section 4). The
stronger form with free x was also run on the same routed netlists, from the
job files of that run with only that setting changed, and proved both units
equal (9 s for ``ade_obuf`` and 58 s for ``ade_lz4c``).

6.1 Timing of the Compressor
----------------------------

The worst setup path of ``ade_lz4c`` at the slow corner runs from the held
job (``u_seal_in.held_job_q``) through the input ready to the enable of the
beat register (``u_seal_in.beat_data_q``). It passes 36 hold buffers. A
timing run on the routed netlist and parasitics of ``make pnr-default`` at
the slow corner finds each of them on the worst hold path of an input port
(``seal_in_tdata`` or ``ctl_all_seal_slot``) whose nets the register path
shares. The worst hold slack at the fast corner is at the read enable of a
literal queue macro, driven from the read pointer of its FIFO.

``make synth UNIT=ade_lz4c`` gives a layout estimate of +6.2 ps and a worst
slack of -1,953 ps for the netlist as written. The worst netlist paths start
at the emitter's sequence register (``u_emit.seq_push_data_q``), where one
inverter drives 35 loads without buffers at a slew of about 2.5 ns, and end
at its cost register (``u_emit.cost_q``). The tightest paths of the estimate
run from the window register of the hash (``u_hash.hold_data_q``) into its
multipliers. Buffering in layout closes all of them with the margin of the
table above, so the RTL was not changed for them.

7 Not Run
=========

The following were not run.

- The gate-level checks of section 5 on a top netlist synthesized after the
  RAM wrapper change of section 3.1. They ran on the netlist before it.
- One call of the whole ``make pnr`` after that change.
- A layout of the whole block at either build, or of the five other units at
  the default build.
- The gate-level checks of section 5 at the default build.
- A design rule check of the GDS outside the router, and LVS.
- Gate-level simulation of the routed netlists, which the equivalence check
  covers instead.
