// ============================================================================
// top.f : top level
// ============================================================================

ade_cte_top.sv
