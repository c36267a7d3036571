// ============================================================================
// ade_lz4d_fetch.sv : output history and far-match read-ahead
// ============================================================================

module ade_lz4d_fetch
  import ade_pkg::*;
  import ade_lz4d_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_fetch_clear,

    // Far matches from the parser
    input  logic   parse_fetch_push_valid,
    input  fetch_t parse_fetch_push,
    output logic   fetch_parse_room,

    // Completed beats from the copy engine
    input logic                  copy_fetch_write_valid,
    input logic [REC_ADDR_W-4:0] copy_fetch_write_word,
    input logic [          63:0] copy_fetch_write_data,

    // Oldest source bytes, byte 0 first
    output logic [63:0] fetch_copy_bytes,
    output logic [ 3:0] fetch_copy_count,
    input  logic [ 3:0] copy_fetch_pop,

    output logic [$clog2(DEPTH+1)-1:0] fetch_queue_count
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int BANK_D = MAX_REC_BYTES / 16;
  localparam int BANK_AW = REC_ADDR_W - 4;
  localparam int WORD8_W = REC_ADDR_W - 3;
  localparam int RING = 32;
  localparam int QPTR_W = $clog2(DEPTH);
  localparam int QCNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Far-match queue
  // ==========================================================================

  fetch_t              entry_q   [DEPTH];
  logic   [QPTR_W-1:0] wr_ptr_q;
  logic   [QPTR_W-1:0] rd_ptr_q;
  logic   [QCNT_W-1:0] count_q;
  logic                queue_pop;
  fetch_t              head;

  // One more push can be in the parser's output register
  assign fetch_parse_room  = (count_q <= QCNT_W'(DEPTH - 2));
  assign head              = entry_q[rd_ptr_q];
  assign fetch_queue_count = count_q;

  always_ff @(posedge clk) begin
    if (parse_fetch_push_valid) entry_q[wr_ptr_q] <= parse_fetch_push;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (ctl_fetch_clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (parse_fetch_push_valid) wr_ptr_q <= wr_ptr_q + QPTR_W'(1);
      if (queue_pop) rd_ptr_q <= rd_ptr_q + QPTR_W'(1);
      count_q <= count_q + QCNT_W'(parse_fetch_push_valid) - QCNT_W'(queue_pop);
    end
  end

  // ==========================================================================
  // Read issue
  // ==========================================================================

  logic [    POS_W-1:0] written_q;
  logic [REC_LEN_W-1:0] done_q;
  logic [REC_LEN_W-1:0] src;
  logic [REC_LEN_W-1:0] rem;
  logic [    POS_W-1:0] ready_bytes;
  logic [          5:0] ring_count_q;
  logic [          5:0] ring_free;
  logic                 read_valid_q;
  logic [          4:0] read_bytes_q;
  logic [          2:0] read_low_q;
  logic                 read_odd_q;
  logic [          4:0] chunk;
  logic                 issue;
  logic [  WORD8_W-1:0] word;

  assign src         = head.src + done_q;
  assign rem         = head.len - done_q;
  assign ready_bytes = (written_q > POS_W'(src)) ? (written_q - POS_W'(src)) : '0;
  assign ring_free   = 6'(RING) - ring_count_q - (read_valid_q ? 6'(read_bytes_q) : 6'd0);
  assign word        = src[3+:WORD8_W];

  // A chunk ends at the second word, at the history written so far, at the
  // end of the match or at the free ring space
  always_comb begin
    chunk = 5'd16 - 5'(src[2:0]);
    if (REC_LEN_W'(chunk) > rem) chunk = 5'(rem);
    if (POS_W'(chunk) > ready_bytes) chunk = 5'(ready_bytes);
    if (6'(chunk) > ring_free) chunk = 5'(ring_free);
  end

  assign issue     = (count_q != '0) && (chunk != 5'd0);
  assign queue_pop = issue && (REC_LEN_W'(chunk) == rem);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= '0;
      written_q    <= '0;
      read_valid_q <= 1'b0;
      read_bytes_q <= '0;
      read_low_q   <= '0;
      read_odd_q   <= 1'b0;
    end else if (ctl_fetch_clear) begin
      done_q       <= '0;
      written_q    <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (issue) done_q <= queue_pop ? '0 : done_q + REC_LEN_W'(chunk);
      if (copy_fetch_write_valid) written_q <= (POS_W'(copy_fetch_write_word) + POS_W'(1)) << 3;
      read_valid_q <= issue;
      if (issue) begin
        read_bytes_q <= chunk;
        read_low_q   <= src[2:0];
        read_odd_q   <= word[0];
      end
    end
  end

  // ==========================================================================
  // History banks
  // ==========================================================================

  logic [       63:0] even_rd_data;
  logic [       63:0] odd_rd_data;
  logic [BANK_AW-1:0] even_rd_addr;
  logic [BANK_AW-1:0] odd_rd_addr;

  // The word above the last one wraps to address 0; its bytes are never used
  assign even_rd_addr = word[1+:BANK_AW] + BANK_AW'(word[0]);
  assign odd_rd_addr  = word[1+:BANK_AW];

  ade_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(BANK_D)
  ) u_hist_even (
      .clk    (clk),
      .wr_en  (copy_fetch_write_valid && !copy_fetch_write_word[0]),
      .wr_addr(copy_fetch_write_word[1+:BANK_AW]),
      .wr_data(copy_fetch_write_data),
      .rd_en  (issue),
      .rd_addr(even_rd_addr),
      .rd_data(even_rd_data)
  );

  ade_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(BANK_D)
  ) u_hist_odd (
      .clk    (clk),
      .wr_en  (copy_fetch_write_valid && copy_fetch_write_word[0]),
      .wr_addr(copy_fetch_write_word[1+:BANK_AW]),
      .wr_data(copy_fetch_write_data),
      .rd_en  (issue),
      .rd_addr(odd_rd_addr),
      .rd_data(odd_rd_data)
  );

  // ==========================================================================
  // Source ring
  // ==========================================================================

  logic [127:0] read_pair;
  logic [127:0] read_chunk;
  logic [7:0] ring_q[RING];
  logic [4:0] ring_wr_q;
  logic [4:0] ring_rd_q;

  assign read_pair  = read_odd_q ? {even_rd_data, odd_rd_data} : {odd_rd_data, even_rd_data};
  assign read_chunk = read_pair >> {read_low_q, 3'b000};

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      for (int k = 0; k < 16; k++) begin
        if (5'(k) < read_bytes_q) ring_q[ring_wr_q+5'(k)] <= read_chunk[8*k+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q    <= '0;
      ring_rd_q    <= '0;
      ring_count_q <= '0;
    end else if (ctl_fetch_clear) begin
      ring_wr_q    <= '0;
      ring_rd_q    <= '0;
      ring_count_q <= '0;
    end else begin
      if (read_valid_q) ring_wr_q <= ring_wr_q + read_bytes_q;
      ring_rd_q    <= ring_rd_q + 5'(copy_fetch_pop);
      ring_count_q <= ring_count_q + (read_valid_q ? 6'(read_bytes_q) : 6'd0) -
                      6'(copy_fetch_pop);
    end
  end

  always_comb begin
    for (int k = 0; k < 8; k++) fetch_copy_bytes[8*k+:8] = ring_q[ring_rd_q+5'(k)];
    fetch_copy_count = (ring_count_q >= 6'd8) ? 4'd8 : 4'(ring_count_q);
  end

endmodule
