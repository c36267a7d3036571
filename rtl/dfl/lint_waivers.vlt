// ============================================================================
// lint_waivers.vlt : DEFLATE engine lint waivers, each with its reason
// ============================================================================

`verilator_config

// The checkers sample the reset in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. At the top level the reset is
// the output of the synchronizer.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q'*"

// The packages hold constants for every unit and both builds, and a build
// need not read each one.
lint_off -rule UNUSEDPARAM -file "*ade_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*ade_dfl_pkg.sv"

// The skid buffer has no count or pointers, so its checker binding ties them
// to zero.
lint_off -rule UNUSEDSIGNAL -file "*ade_common_chk.sv" -match "*'count'*"
lint_off -rule UNUSEDSIGNAL -file "*ade_common_chk.sv" -match "*'wr_ptr_q'*"
lint_off -rule UNUSEDSIGNAL -file "*ade_common_chk.sv" -match "*'rd_ptr_q'*"

// The block transfers name their abort flag after the specification's term.
// It clashes with a C++ library name only in Verilator's own output.
lint_off -rule SYMRSVDWORD -file "*ade_dfl_pkg.sv" -match "*'abort'*"

// One table builder serves both codes. The literal/length side never reads
// the empty flag, and the distance side has no end-of-block length.
lint_off -rule UNUSEDSIGNAL -file "*ade_dfl_dec.sv" -match "*'ll_empty'*"
lint_off -rule UNUSEDSIGNAL -file "*ade_dfl_dec.sv" -match "*'d_lens_eob'*"
