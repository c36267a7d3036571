// ============================================================================
// ade_dfl_match_parse.sv : one-window-per-cycle greedy parse loop
// ============================================================================

module ade_dfl_match_parse
  import ade_dfl_pkg::*;
  import ade_dfl_match_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,

    // Window w + 1, whose candidate is chosen in this cycle
    input slot_kind_e                                     ps_kind_q,
    input slot_t                                          ps_slot_q,
    input logic       [63:0]                              ps_data_q,
    input logic       [ 7:0]                              ps_qual_q,
    input logic       [ 7:0][DIST_W-1:0]                  ps_dist_q,
    input logic       [ 7:0][       3:0]                  ps_ref_cap_q,
    input logic       [ 7:0][       4:0]                  ps_ring_q,
    input logic       [ 7:0][       3:0][RING_BANK_W-1:0] ps_bank_addr_q,
    input logic       [23:0]                              ps_limit_q,
    input logic       [ 7:0]                              ps_alias_q,
    input logic       [23:0]                              ps_next_bytes,

    // Alias checks of the window at ps hold the pipeline
    output logic parse_hold,

    // History read
    output logic                          parse_rd_en,
    output logic [  3:0][RING_BANK_W-1:0] parse_rd_bank_addr,
    input  logic [255:0]                  parse_rd_data,

    // Window w, decided in this cycle
    output slot_kind_e              ev_kind_q,
    output slot_t                   ev_slot_q,
    output logic       [      63:0] ev_data_q,
    output logic                    ev_start_q,
    output logic       [       2:0] ev_index_q,
    output logic       [DIST_W-1:0] ev_dist_q,
    output logic       [       3:0] ev_ref_cap_q,
    output logic       [       7:0] ev_back_q,
    output logic                    ev_end_q,
    output logic       [       4:0] ev_end_index_q,
    output logic                    ev_busy_q
);

  slot_kind_e                                                pp_kind_q;
  slot_t                                                     pp_slot_q;
  logic       [      63:0]                                   pp_data_q;
  logic       [      63:0]                                   pp_prev_data_q;
  logic       [      23:0]                                   pp_limit_q;
  logic                                                      pp_busy_q;
  logic       [       7:0]                                   pp_start_q;
  logic       [      15:0]                                   pp_from_q;
  logic       [       7:0][     DIST_W-1:0]                  pp_dist_q;
  logic       [       7:0][            3:0]                  pp_ref_cap_q;
  logic       [DIST_W-1:0]                                   start_dist;
  logic       [       3:0]                                   start_ref_cap;
  logic       [       4:0]                                   pp_ring_q;
  logic       [       4:0]                                   pp_cont_ring_q;
  logic       [       3:0][RING_BANK_W-1:0]                  pp_cont_bank_addr_q;

  logic                                                      ps_window;
  logic                                                      pp_window;
  logic       [      23:0][            7:0]                  view_current;
  logic       [      23:0][            7:0]                  view_reference;
  logic       [      23:0]                                   view_equal;
  logic       [      15:0]                                   view_keep;
  logic                                                      active;
  logic                                                      busy_next;
  logic       [       7:0]                                   allow;
  logic       [       7:0]                                   candidate;
  logic       [       7:0]                                   select;
  logic                                                      continue_match;

  logic       [       4:0]                                   cont_next_ring;
  logic       [       3:0][RING_BANK_W-1:0]                  cont_next_bank_addr;
  logic       [       7:0][            4:0]                  cand_cont_ring;
  logic       [       7:0][            3:0][RING_BANK_W-1:0] cand_cont_bank_addr;
  logic       [       4:0]                                   issue_cont_ring;
  logic       [       3:0][RING_BANK_W-1:0]                  issue_cont_bank_addr;
  logic       [       4:0]                                   issue_ring;
  logic       [       3:0][RING_BANK_W-1:0]                  issue_bank_addr;
  logic       [      15:0]                                   issue_from;

  logic       [       7:0]                                   probe_done_q;
  logic       [       7:0]                                   probe_q;
  logic       [       2:0]                                   probe_index_q;
  logic       [       4:0]                                   probe_ring_q;
  logic       [       7:0]                                   alias_fail_q;
  logic       [       3:0][RING_BANK_W-1:0]                  last_bank_addr_q;
  logic       [       7:0]                                   probe_pending;
  logic       [       7:0]                                   lowest_plain;
  logic                                                      pp_active;
  logic                                                      eval_needed;
  logic                                                      eval_done_q;
  logic       [       7:0]                                   useful_q;
  logic       [       7:0]                                   allowed_plain;
  logic       [       7:0]                                   lowest_allowed_plain;
  logic       [       7:0]                                   useful_eval;
  logic                                                      probe_restore;
  logic       [       7:0]                                   probe_useful;
  logic       [       7:0]                                   probe_next;
  logic       [       3:0][RING_BANK_W-1:0]                  probe_bank_addr;
  logic       [       4:0]                                   probe_ring;
  logic       [       2:0]                                   probe_index;
  logic       [       4:0]                                   probe_offset;
  logic       [      31:0]                                   probe_current;
  logic       [      31:0]                                   probe_reference;
  logic       [      87:0]                                   ps_bytes;

  logic       [       2:0]                                   start_index;
  logic       [       7:0]                                   back_equal;
  logic       [       4:0]                                   end_index;

  assign ps_window = (ps_kind_q == SLOT_WINDOW);
  assign pp_window = (pp_kind_q == SLOT_WINDOW);

  // ==========================================================================
  // Compare
  // ==========================================================================

  // Current bytes come from the pipeline (windows w - 1, w and w + 1) and the
  // reference bytes from the read issued one step earlier.
  assign view_current = {ps_data_q, pp_data_q, pp_prev_data_q};

  always_comb begin
    for (int k = 0; k < 24; k++) begin
      view_reference[k] = parse_rd_data[8*((32'(pp_ring_q)+k)%32)+:8];
      view_equal[k]     = (view_current[k] == view_reference[k]) && pp_limit_q[k];
    end
  end

  // view_keep[n] covers view byte 8 + n: one where the match holds or where
  // it has not been checked.
  assign view_keep = view_equal[23:8] | ~pp_from_q;
  assign active    = pp_busy_q || (pp_start_q != '0);
  assign busy_next = active && (&view_keep);

  // ==========================================================================
  // Candidate select
  // ==========================================================================

  // Position i of window w + 1 may start a match once the active match has
  // failed at or before it.
  always_comb begin
    logic keep_run;
    keep_run = &view_keep[7:0];
    for (int i = 0; i < 8; i++) begin
      keep_run = keep_run && view_keep[8+i];
      allow[i] = !active || !keep_run;
    end
  end

  // A block's first window starts afresh, since no match crosses a block end.
  always_comb begin
    continue_match = busy_next && ps_window && !ps_slot_q.blk_first && !parse_hold;
    candidate      = (ps_qual_q & ~alias_fail_q & {8{!parse_hold}}) &
                     (ps_slot_q.blk_first ? 8'hFF : allow);
    select = candidate & (~candidate + 8'd1);
  end

  // Continuing moves the view up one word, so the bank that held the lowest
  // word steps to its next address. These steps work on registers only, so
  // the address of every read is ready a cycle before it is issued.
  always_comb begin
    cont_next_ring = pp_cont_ring_q + 5'd8;
    for (int bank = 0; bank < 4; bank++) begin
      cont_next_bank_addr[bank] = pp_cont_bank_addr_q[bank] +
                                  RING_BANK_W'(pp_cont_ring_q[4:3] == 2'(bank));
    end
    for (int i = 0; i < 8; i++) begin
      cand_cont_ring[i] = ps_ring_q[i] + 5'd8;
      for (int bank = 0; bank < 4; bank++) begin
        cand_cont_bank_addr[i][bank] = ps_bank_addr_q[i][bank] +
                                       RING_BANK_W'(ps_ring_q[i][4:3] == 2'(bank));
      end
    end
  end

  // Read address mux, one-hot
  always_comb begin
    issue_ring           = continue_match ? pp_cont_ring_q : '0;
    issue_bank_addr      = continue_match ? pp_cont_bank_addr_q : '0;
    issue_from           = continue_match ? 16'hFF00 : '0;
    issue_cont_ring      = continue_match ? cont_next_ring : '0;
    issue_cont_bank_addr = continue_match ? cont_next_bank_addr : '0;
    for (int i = 0; i < 8; i++) begin
      if (select[i]) begin
        issue_ring           = issue_ring | ps_ring_q[i];
        issue_bank_addr      = issue_bank_addr | ps_bank_addr_q[i];
        issue_from           = issue_from | (16'hFFFF << i);
        issue_cont_ring      = issue_cont_ring | cand_cont_ring[i];
        issue_cont_bank_addr = issue_cont_bank_addr | cand_cont_bank_addr[i];
      end
    end
  end

  // ==========================================================================
  // Alias checks
  // ==========================================================================

  // Before the window at ps may step, each aliased candidate reads its view
  // through the parser's own port, one per cycle, and a candidate whose
  // source bytes differ is dropped. The last cycle reads the parser's
  // previous address again, so the match in pp finds its data unchanged.
  //
  // Only aliases that are allowed and below the lowest allowed other
  // candidate can change the choice. With no match in pp every position is
  // allowed. With a match in pp the first hold cycle takes the allowed
  // positions from the parser's own compare, before any check read.
  assign pp_active = (pp_busy_q || (pp_start_q != '0)) && !ps_slot_q.blk_first;
  assign eval_needed = pp_active && (ps_alias_q != '0) && !eval_done_q;
  assign lowest_plain = (ps_qual_q & ~ps_alias_q) & (~(ps_qual_q & ~ps_alias_q) + 8'd1);
  assign allowed_plain = ps_qual_q & ~ps_alias_q & allow;
  assign lowest_allowed_plain = allowed_plain & (~allowed_plain + 8'd1);
  assign useful_eval = ps_alias_q & allow & (lowest_allowed_plain - 8'd1);
  assign probe_useful = pp_active ? useful_q : lowest_plain - 8'd1;
  assign probe_pending = ps_alias_q & ~probe_done_q & probe_useful;
  assign probe_next = probe_pending & (~probe_pending + 8'd1);
  assign probe_restore = (probe_pending == '0) && (probe_q != '0);
  assign parse_hold = eval_needed || (probe_pending != '0) || (probe_q != '0);

  always_comb begin
    probe_bank_addr = probe_restore ? last_bank_addr_q : '0;
    probe_ring      = '0;
    probe_index     = '0;
    for (int i = 0; i < 8; i++) begin
      if (probe_next[i]) begin
        probe_bank_addr = probe_bank_addr | ps_bank_addr_q[i];
        probe_ring      = probe_ring | ps_ring_q[i];
        probe_index     = probe_index | 3'(i);
      end
    end
  end

  assign ps_bytes     = {ps_next_bytes, ps_data_q};
  assign probe_offset = probe_ring_q + 5'd8 + 5'(probe_index_q);

  always_comb begin
    probe_current = ps_bytes[8*probe_index_q+:32];
    for (int t = 0; t < 4; t++) begin
      probe_reference[8*t+:8] = parse_rd_data[8*((32'(probe_offset)+t)%32)+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_done_q <= '0;
      probe_q      <= '0;
      alias_fail_q <= '0;
      eval_done_q  <= 1'b0;
      useful_q     <= '0;
    end else if (step) begin
      probe_done_q <= '0;
      probe_q      <= '0;
      alias_fail_q <= '0;
      eval_done_q  <= 1'b0;
      useful_q     <= '0;
    end else begin
      if (eval_needed) begin
        eval_done_q <= 1'b1;
        useful_q    <= useful_eval;
      end
      probe_done_q <= probe_done_q | probe_next;
      probe_q      <= probe_next;
      if ((probe_q != '0) && (probe_current != probe_reference)) begin
        alias_fail_q <= alias_fail_q | probe_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_next != '0) begin
      probe_index_q <= probe_index;
      probe_ring_q  <= probe_ring;
    end
    if (step) last_bank_addr_q <= issue_bank_addr;
  end

  // The ring is read on every step of a window, so that the read enable does
  // not wait for the candidate select. Data read without a match is not used.
  assign parse_rd_en = (step && ps_window) || (probe_next != '0) || probe_restore;
  assign parse_rd_bank_addr = issue_bank_addr | probe_bank_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_kind_q  <= SLOT_NONE;
      pp_busy_q  <= 1'b0;
      pp_start_q <= '0;
    end else if (step) begin
      pp_kind_q  <= ps_kind_q;
      pp_busy_q  <= continue_match;
      pp_start_q <= ps_window ? select : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      pp_slot_q           <= ps_slot_q;
      pp_data_q           <= ps_data_q;
      pp_prev_data_q      <= pp_data_q;
      pp_limit_q          <= ps_limit_q;
      pp_from_q           <= issue_from;
      pp_ring_q           <= issue_ring;
      pp_cont_ring_q      <= issue_cont_ring;
      pp_cont_bank_addr_q <= issue_cont_bank_addr;
      pp_dist_q           <= ps_dist_q;
      pp_ref_cap_q        <= ps_ref_cap_q;
    end
  end

  // ==========================================================================
  // Window result
  // ==========================================================================

  // The distance of the chosen candidate is picked here, a stage after the
  // select, to keep it off the loop.
  always_comb begin
    start_index   = '0;
    start_dist    = '0;
    start_ref_cap = '0;
    for (int i = 0; i < 8; i++) begin
      if (pp_start_q[i]) begin
        start_index   = 3'(i);
        start_dist    = start_dist | pp_dist_q[i];
        start_ref_cap = start_ref_cap | pp_ref_cap_q[i];
      end
    end
    for (int j = 0; j < 8; j++) begin
      back_equal[j] = view_equal[5'(start_index)+5'(7-j)];
    end
    end_index = 5'd23;
    for (int k = 23; k >= 8; k--) begin
      if (!view_keep[k-8]) end_index = 5'(k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_kind_q  <= SLOT_NONE;
      ev_start_q <= 1'b0;
      ev_end_q   <= 1'b0;
      ev_busy_q  <= 1'b0;
    end else if (step) begin
      ev_kind_q  <= pp_kind_q;
      ev_start_q <= pp_window && (pp_start_q != '0);
      ev_end_q   <= pp_window && active && !busy_next;
      ev_busy_q  <= pp_window && busy_next;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      ev_slot_q      <= pp_slot_q;
      ev_data_q      <= pp_data_q;
      ev_index_q     <= start_index;
      ev_dist_q      <= start_dist;
      ev_ref_cap_q   <= start_ref_cap;
      ev_back_q      <= back_equal;
      ev_end_index_q <= end_index;
    end
  end

endmodule
