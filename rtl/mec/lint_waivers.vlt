// ============================================================================
// lint_waivers.vlt : memory-encryption controller lint waivers, with reasons
// ============================================================================

`verilator_config

// The checkers sample the reset in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The packages hold constants for every unit and both builds, and a build
// need not read each one.
lint_off -rule UNUSEDPARAM -file "*ade_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*ade_mec_pkg.sv"

// The skid buffer has no count or pointers, so its checker binding ties them
// to zero.
lint_off -rule UNUSEDSIGNAL -file "*ade_common_chk.sv" -match "*'count'*"
lint_off -rule UNUSEDSIGNAL -file "*ade_common_chk.sv" -match "*'wr_ptr_q'*"
lint_off -rule UNUSEDSIGNAL -file "*ade_common_chk.sv" -match "*'rd_ptr_q'*"
