// ============================================================================
// req.f : memory-encryption request unit
// ============================================================================

ade_mec_req_pkg.sv
ade_mec_req_pick.sv
ade_mec_req_beat.sv
ade_mec_req_wline.sv
ade_mec_req_win.sv
ade_mec_req_lbuf.sv
ade_mec_req_mac.sv
ade_mec_req_err.sv
ade_mec_req_table.sv
ade_mec_req_issue.sv
ade_mec_req_seq.sv
ade_mec_req_rel.sv
ade_mec_req_rout.sv
ade_mec_req_wcq.sv
ade_mec_req.sv
