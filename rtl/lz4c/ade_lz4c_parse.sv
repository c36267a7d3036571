// ============================================================================
// ade_lz4c_parse.sv : one-window-per-cycle match parser
// ============================================================================

module ade_lz4c_parse
  import ade_pkg::*;
#(
    parameter int BANK_W = REC_ADDR_W - 5
) (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic rec_buf_q,

    // Window w + 1, whose candidate is chosen in this cycle
    input logic                                             ps_valid_q,
    input logic                                             ps_first_q,
    input logic                                             ps_last_q,
    input logic [REC_LEN_W-1:0]                             ps_pos_q,
    input logic [         63:0]                             ps_beat_q,
    input logic [          7:0]                             ps_qual_q,
    input logic [          7:0][REC_ADDR_W-1:0]             ps_ref_q,
    input logic [          7:0][           4:0]             ps_ring_q,
    input logic [          7:0][           3:0][BANK_W-1:0] ps_bank_addr_q,
    input logic [         23:0]                             ps_limit_q,

    // History read
    output logic                     parse_rd_en,
    output logic                     parse_rd_buf,
    output logic [  3:0][BANK_W-1:0] parse_rd_bank_addr,
    input  logic [255:0]             parse_rd_data,

    // Window w, decided in this cycle
    output logic                  ev_valid_q,
    output logic                  ev_first_q,
    output logic                  ev_last_q,
    output logic [ REC_LEN_W-1:0] ev_pos_q,
    output logic [          63:0] ev_beat_q,
    output logic                  ev_start_q,
    output logic [           2:0] ev_index_q,
    output logic [REC_ADDR_W-1:0] ev_ref_q,
    output logic [           7:0] ev_back_q,
    output logic                  ev_end_q,
    output logic [           4:0] ev_end_index_q,
    output logic                  ev_busy_q
);

  logic                                          pp_valid_q;
  logic                                          pp_first_q;
  logic                                          pp_last_q;
  logic [ REC_LEN_W-1:0]                         pp_pos_q;
  logic [          63:0]                         pp_beat_q;
  logic [          63:0]                         pp_prev_beat_q;
  logic [          23:0]                         pp_limit_q;
  logic                                          pp_busy_q;
  logic [           7:0]                         pp_start_q;
  logic [          15:0]                         pp_from_q;
  logic [REC_ADDR_W-1:0]                         pp_ref_q;
  logic [           4:0]                         pp_ring_q;
  logic [           4:0]                         pp_cont_ring_q;
  logic [           3:0][BANK_W-1:0]             pp_cont_bank_addr_q;

  logic [          23:0][       7:0]             view_current;
  logic [          23:0][       7:0]             view_reference;
  logic [          23:0]                         view_equal;
  logic [          15:0]                         view_keep;
  logic                                          active;
  logic                                          busy_next;
  logic [           7:0]                         allow;
  logic [           7:0]                         candidate;
  logic [           7:0]                         select;
  logic                                          continue_match;

  logic [           4:0]                         cont_next_ring;
  logic [           3:0][BANK_W-1:0]             cont_next_bank_addr;
  logic [           7:0][       4:0]             cand_cont_ring;
  logic [           7:0][       3:0][BANK_W-1:0] cand_cont_bank_addr;
  logic [           4:0]                         issue_cont_ring;
  logic [           3:0][BANK_W-1:0]             issue_cont_bank_addr;
  logic [           4:0]                         issue_ring;
  logic [           3:0][BANK_W-1:0]             issue_bank_addr;
  logic [REC_ADDR_W-1:0]                         issue_ref;
  logic [          15:0]                         issue_from;

  logic [           2:0]                         start_index;
  logic [           7:0]                         back_equal;
  logic [           4:0]                         end_index;

  // ==========================================================================
  // Compare
  // ==========================================================================

  // Current bytes come from the pipeline (windows w - 1, w and w + 1) and the
  // reference bytes from the read issued one step earlier.
  assign view_current = {ps_beat_q, pp_beat_q, pp_prev_beat_q};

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

  always_comb begin
    continue_match = busy_next && !ps_first_q;
    candidate      = ps_qual_q & (ps_first_q ? 8'hFF : allow);
    select         = candidate & (~candidate + 8'd1);
  end

  // Continuing moves the view up one word, so the bank that held the lowest
  // word steps to its next address. These steps work on registers only, so
  // the address of every read is ready a cycle before it is issued.
  always_comb begin
    cont_next_ring = pp_cont_ring_q + 5'd8;
    for (int bank = 0; bank < 4; bank++) begin
      cont_next_bank_addr[bank] = pp_cont_bank_addr_q[bank] +
                                  BANK_W'(pp_cont_ring_q[4:3] == 2'(bank));
    end
    for (int i = 0; i < 8; i++) begin
      cand_cont_ring[i] = ps_ring_q[i] + 5'd8;
      for (int bank = 0; bank < 4; bank++) begin
        cand_cont_bank_addr[i][bank] = ps_bank_addr_q[i][bank] +
                                       BANK_W'(ps_ring_q[i][4:3] == 2'(bank));
      end
    end
  end

  // Read address mux, one-hot
  always_comb begin
    issue_ring           = continue_match ? pp_cont_ring_q : '0;
    issue_bank_addr      = continue_match ? pp_cont_bank_addr_q : '0;
    issue_ref            = '0;
    issue_from           = continue_match ? 16'hFF00 : '0;
    issue_cont_ring      = continue_match ? cont_next_ring : '0;
    issue_cont_bank_addr = continue_match ? cont_next_bank_addr : '0;
    for (int i = 0; i < 8; i++) begin
      if (select[i]) begin
        issue_ring           = issue_ring | ps_ring_q[i];
        issue_bank_addr      = issue_bank_addr | ps_bank_addr_q[i];
        issue_ref            = issue_ref | ps_ref_q[i];
        issue_from           = issue_from | (16'hFFFF << i);
        issue_cont_ring      = issue_cont_ring | cand_cont_ring[i];
        issue_cont_bank_addr = issue_cont_bank_addr | cand_cont_bank_addr[i];
      end
    end
  end

  assign parse_rd_en        = step && ps_valid_q && (continue_match || (select != '0));
  assign parse_rd_buf       = rec_buf_q;
  assign parse_rd_bank_addr = issue_bank_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_valid_q <= 1'b0;
      pp_busy_q  <= 1'b0;
      pp_start_q <= '0;
    end else if (step) begin
      pp_valid_q <= ps_valid_q;
      pp_busy_q  <= ps_valid_q && continue_match;
      pp_start_q <= ps_valid_q ? select : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      pp_first_q          <= ps_first_q;
      pp_last_q           <= ps_last_q;
      pp_pos_q            <= ps_pos_q;
      pp_beat_q           <= ps_beat_q;
      pp_prev_beat_q      <= pp_beat_q;
      pp_limit_q          <= ps_limit_q;
      pp_from_q           <= issue_from;
      pp_ref_q            <= issue_ref;
      pp_ring_q           <= issue_ring;
      pp_cont_ring_q      <= issue_cont_ring;
      pp_cont_bank_addr_q <= issue_cont_bank_addr;
    end
  end

  // ==========================================================================
  // Window result
  // ==========================================================================

  always_comb begin
    start_index = '0;
    for (int i = 0; i < 8; i++) begin
      if (pp_start_q[i]) start_index = 3'(i);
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
      ev_valid_q <= 1'b0;
      ev_start_q <= 1'b0;
      ev_end_q   <= 1'b0;
      ev_busy_q  <= 1'b0;
    end else if (step) begin
      ev_valid_q <= pp_valid_q;
      ev_start_q <= pp_valid_q && (pp_start_q != '0);
      ev_end_q   <= pp_valid_q && active && !busy_next;
      ev_busy_q  <= pp_valid_q && busy_next;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      ev_first_q     <= pp_first_q;
      ev_last_q      <= pp_last_q;
      ev_pos_q       <= pp_pos_q;
      ev_beat_q      <= pp_beat_q;
      ev_index_q     <= start_index;
      ev_ref_q       <= pp_ref_q;
      ev_back_q      <= back_equal;
      ev_end_index_q <= end_index;
    end
  end

endmodule
