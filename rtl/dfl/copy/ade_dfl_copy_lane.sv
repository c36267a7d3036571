// ============================================================================
// ade_dfl_copy_lane.sv : copy lanes, history and beat packing
// ============================================================================

module ade_dfl_copy_lane
  import ade_dfl_pkg::*;
#(
    parameter int POS_W = INF_WINDOW_LOG
) (
    input logic clk,
    input logic rst_n,

    output logic lane_advance,

    // Chunk plan
    input logic                     plan_valid,
    input logic                     plan_end,
    input status_e                  plan_status,
    input logic                     plan_lit,
    input logic                     plan_bank,
    input logic    [      3:0]      plan_bytes,
    input logic    [POS_W-1:0]      plan_pos,
    input logic    [POS_W-1:0]      plan_src,
    input logic    [     63:0]      plan_lit_data,
    input logic    [      7:0][4:0] plan_ring_index,

    // Beats to the output queue
    output logic           lane_beat_valid,
    input  logic           lane_beat_ready,
    output logic    [63:0] lane_beat_data,
    output logic    [ 7:0] lane_beat_keep,
    output logic           lane_beat_last,
    output logic           lane_beat_user,
    output status_e        lane_beat_status
);

  localparam int LANES = 8;
  localparam int RING = 32;
  localparam int WORD_W = POS_W - 3;
  localparam int BANK_AW = POS_W - 4;
  localparam int BANK_DEPTH = 2 ** BANK_AW;

  logic               advance;

  // ==========================================================================
  // History bank reads
  // ==========================================================================

  // Words alternate between an even and an odd bank, so the two words under
  // any eight source bytes are read in one cycle. The even word above the
  // last odd word wraps to address 0, as the ring does.
  logic [ WORD_W-1:0] read_word;
  logic               read_en;
  logic [BANK_AW-1:0] even_rd_addr;
  logic [BANK_AW-1:0] odd_rd_addr;
  logic [       63:0] even_rd_data;
  logic [       63:0] odd_rd_data;

  assign read_word    = plan_src[POS_W-1:3];
  assign read_en      = advance && plan_valid && plan_bank;
  assign even_rd_addr = read_word[WORD_W-1:1] + BANK_AW'(read_word[0]);
  assign odd_rd_addr  = read_word[WORD_W-1:1];

  // ==========================================================================
  // Lane stage registers
  // ==========================================================================

  logic                     x_valid_q;
  logic                     x_end_q;
  status_e                  x_status_q;
  logic                     x_lit_q;
  logic                     x_bank_q;
  logic    [      3:0]      x_bytes_q;
  logic    [POS_W-1:0]      x_pos_q;
  logic    [      2:0]      x_rotate_q;
  logic                     x_odd_q;
  logic    [     63:0]      x_lit_data_q;
  logic    [LANES-1:0][4:0] x_ring_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
    end else if (advance) begin
      x_valid_q <= plan_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_end_q        <= 1'b0;
      x_status_q     <= ST_OK;
      x_lit_q        <= 1'b0;
      x_bank_q       <= 1'b0;
      x_bytes_q      <= '0;
      x_pos_q        <= '0;
      x_rotate_q     <= '0;
      x_odd_q        <= 1'b0;
      x_lit_data_q   <= '0;
      x_ring_index_q <= '0;
    end else if (advance && plan_valid) begin
      x_end_q        <= plan_end;
      x_status_q     <= plan_status;
      x_lit_q        <= plan_lit;
      x_bank_q       <= plan_bank;
      x_bytes_q      <= plan_bytes;
      x_pos_q        <= plan_pos;
      x_rotate_q     <= plan_src[2:0];
      x_odd_q        <= read_word[0];
      x_lit_data_q   <= plan_lit_data;
      x_ring_index_q <= plan_ring_index;
    end
  end

  // ==========================================================================
  // Lane bytes
  // ==========================================================================

  logic [  7:0] ring_q     [ RING];
  logic [127:0] bank_pair;
  logic [ 63:0] bank_bytes;
  logic [  7:0] lane_byte  [LANES];

  assign bank_pair  = x_odd_q ? {even_rd_data, odd_rd_data} : {odd_rd_data, even_rd_data};
  assign bank_bytes = 64'(bank_pair >> {x_rotate_q, 3'b000});

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (x_lit_q) begin
        lane_byte[i] = x_lit_data_q[8*i+:8];
      end else if (x_bank_q) begin
        lane_byte[i] = bank_bytes[8*i+:8];
      end else begin
        lane_byte[i] = ring_q[x_ring_index_q[i]];
      end
    end
  end

  // ==========================================================================
  // Recent-byte ring
  // ==========================================================================

  // Every byte goes to the slot of its position modulo 32. Near matches read
  // it, and completed words are taken from it for the output and the banks.
  logic x_write;

  assign x_write = advance && x_valid_q && !x_end_q;

  always_ff @(posedge clk) begin
    if (x_write) begin
      for (int slot = 0; slot < RING; slot++) begin
        logic [4:0] lane;
        lane = 5'(slot) - x_pos_q[4:0];
        if (lane < 5'(x_bytes_q)) ring_q[slot] <= lane_byte[lane[2:0]];
      end
    end
  end

  // A chunk of at most eight bytes completes at most the word it starts in
  logic x_word_done;

  assign x_word_done = x_valid_q && !x_end_q && ({1'b0, x_pos_q[2:0]} + x_bytes_q >= 4'd8);

  // ==========================================================================
  // Beat stage registers
  // ==========================================================================

  logic                 b_word_q;
  logic    [WORD_W-1:0] b_word_addr_q;
  logic                 b_end_q;
  status_e              b_status_q;
  logic    [       2:0] b_end_fill_q;
  logic    [       1:0] b_end_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_word_q      <= 1'b0;
      b_word_addr_q <= '0;
      b_end_q       <= 1'b0;
      b_status_q    <= ST_OK;
      b_end_fill_q  <= '0;
      b_end_slot_q  <= '0;
    end else if (advance) begin
      b_word_q      <= x_word_done;
      b_word_addr_q <= x_pos_q[POS_W-1:3];
      b_end_q       <= x_valid_q && x_end_q;
      b_status_q    <= x_status_q;
      b_end_fill_q  <= x_pos_q[2:0];
      b_end_slot_q  <= x_pos_q[4:3];
    end
  end

  // ==========================================================================
  // Beat packing
  // ==========================================================================

  // A full beat waits as pending until the next one completes or the job
  // ends, because only the end tells whether it carries tlast.
  logic        pend_valid_q;
  logic [ 1:0] pend_slot_q;
  logic        pend_sent_q;
  logic        part_sent_q;

  logic        end_ok;
  logic        has_part;
  logic        need_tail;
  logic        step_pend;
  logic        step_part;
  logic        step_last;
  logic [ 1:0] push_slot;
  logic [ 7:0] part_keep;

  logic [63:0] ring_word    [RING/LANES];

  always_comb begin
    for (int slot = 0; slot < RING / LANES; slot++) begin
      for (int i = 0; i < LANES; i++) ring_word[slot][8*i+:8] = ring_q[LANES*slot+i];
    end
  end

  assign end_ok    = (b_status_q == ST_OK);
  assign has_part  = (b_end_fill_q != '0);
  assign need_tail = !end_ok || (!pend_valid_q && !has_part);
  assign step_pend = pend_valid_q && !pend_sent_q;
  assign step_part = !step_pend && has_part && !part_sent_q;
  assign step_last = step_pend ? (!has_part && !need_tail) : step_part ? !need_tail : 1'b1;
  assign push_slot = step_pend ? pend_slot_q : b_end_slot_q;

  always_comb begin
    part_keep = '0;
    for (int i = 0; i < LANES; i++) part_keep[i] = (3'(i) < b_end_fill_q);
  end

  // Every push waits for room, and a job end holds the pipeline until its
  // last beat is queued
  assign advance = lane_beat_ready && !(b_end_q && !step_last);
  assign lane_advance = advance;

  always_comb begin
    lane_beat_valid  = 1'b0;
    lane_beat_data   = '0;
    lane_beat_keep   = '0;
    lane_beat_last   = 1'b0;
    lane_beat_user   = 1'b0;
    lane_beat_status = b_status_q;
    if (b_end_q) begin
      lane_beat_valid = lane_beat_ready;
      if (step_pend) begin
        lane_beat_data = ring_word[push_slot];
        lane_beat_keep = 8'hff;
        lane_beat_last = step_last;
      end else if (step_part) begin
        lane_beat_data = ring_word[push_slot];
        for (int i = 0; i < LANES; i++) begin
          if (!part_keep[i]) lane_beat_data[8*i+:8] = 8'h00;
        end
        lane_beat_keep = part_keep;
        lane_beat_last = step_last;
      end else begin
        lane_beat_last = 1'b1;
        lane_beat_user = !end_ok;
      end
    end else if (b_word_q && pend_valid_q) begin
      lane_beat_valid = lane_beat_ready;
      lane_beat_data  = ring_word[pend_slot_q];
      lane_beat_keep  = 8'hff;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_slot_q  <= '0;
      pend_sent_q  <= 1'b0;
      part_sent_q  <= 1'b0;
    end else if (b_end_q && lane_beat_ready) begin
      if (step_last) begin
        pend_valid_q <= 1'b0;
        pend_sent_q  <= 1'b0;
        part_sent_q  <= 1'b0;
      end else begin
        pend_sent_q <= pend_sent_q || step_pend;
        part_sent_q <= part_sent_q || step_part;
      end
    end else if (advance && b_word_q) begin
      pend_valid_q <= 1'b1;
      pend_slot_q  <= b_word_addr_q[1:0];
    end
  end

  // ==========================================================================
  // History banks
  // ==========================================================================

  logic        bank_write;
  logic [63:0] bank_write_data;

  assign bank_write      = advance && b_word_q;
  assign bank_write_data = ring_word[b_word_addr_q[1:0]];

  ade_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(BANK_DEPTH)
  ) u_hist_even (
      .clk    (clk),
      .wr_en  (bank_write && !b_word_addr_q[0]),
      .wr_addr(b_word_addr_q[WORD_W-1:1]),
      .wr_data(bank_write_data),
      .rd_en  (read_en),
      .rd_addr(even_rd_addr),
      .rd_data(even_rd_data)
  );

  ade_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(BANK_DEPTH)
  ) u_hist_odd (
      .clk    (clk),
      .wr_en  (bank_write && b_word_addr_q[0]),
      .wr_addr(b_word_addr_q[WORD_W-1:1]),
      .wr_data(bank_write_data),
      .rd_en  (read_en),
      .rd_addr(odd_rd_addr),
      .rd_data(odd_rd_data)
  );

endmodule
