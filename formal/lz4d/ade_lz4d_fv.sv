// ============================================================================
// ade_lz4d_fv.sv : decompressor read gate proof wrapper
// ============================================================================

module ade_lz4d_fv
  import ade_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ctl_all_zeroize_valid,
    input logic      [CTX_W-1:0] ctl_all_zeroize_ctx,
    input logic                  obuf_lz4d_rel_valid,
    input open_rel_t             obuf_lz4d_rel,
    input logic      [BLK_W-1:0] obuf_lz4d_rd_data,
    input logic                  open_out_tready
);

  localparam int WORD_W = REC_ADDR_W - 4;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic              lz4d_obuf_rel_ready;
  logic              lz4d_obuf_rd_valid;
  logic              lz4d_obuf_rd_buf;
  logic [WORD_W-1:0] lz4d_obuf_rd_addr;
  logic              lz4d_obuf_free_valid;
  logic              lz4d_obuf_free_buf;
  logic              lz4d_ctl_cpl_valid;
  cpl_t              lz4d_ctl_cpl;
  logic              open_out_tvalid;
  logic [      63:0] open_out_tdata;
  logic [       7:0] open_out_tkeep;
  logic              open_out_tlast;
  logic              open_out_tuser;

  ade_lz4d u_lz4d (.*);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Buffers held by the decompressor
  // ==========================================================================

  // A buffer is held from the release that names it until its free
  logic                        rel_fire;
  logic [       1:0]           held_q;
  logic [       1:0][WORD_W:0] words_q;
  logic [WORD_W+4:0]           stored;

  assign rel_fire = obuf_lz4d_rel_valid && lz4d_obuf_rel_ready;
  assign stored   = (obuf_lz4d_rel.payload_len > BKT_LEN_W'(MAX_REC_BYTES)) ?
                    (WORD_W + 5)'(MAX_REC_BYTES) : (WORD_W + 5)'(obuf_lz4d_rel.payload_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= '0;
      words_q <= '0;
    end else begin
      if (lz4d_obuf_free_valid) held_q[lz4d_obuf_free_buf] <= 1'b0;
      if (rel_fire) begin
        held_q[obuf_lz4d_rel.buf_sel]  <= 1'b1;
        words_q[obuf_lz4d_rel.buf_sel] <= (WORD_W + 1)'((stored + (WORD_W + 5)'(15)) >> 4);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      // Reads only inside a released, not yet freed buffer
      if (lz4d_obuf_rd_valid) begin
        assert (held_q[lz4d_obuf_rd_buf]);
        assert ((WORD_W + 1)'(lz4d_obuf_rd_addr) < words_q[lz4d_obuf_rd_buf]);
      end

      // Frees only a held buffer, once
      if (lz4d_obuf_free_valid) assert (held_q[lz4d_obuf_free_buf]);

      // Takes a release only after freeing the previous buffer
      if (rel_fire) assert (held_q == '0);
    end
  end

  // ==========================================================================
  // Invariants for the induction
  // ==========================================================================

  logic parse_busy;

  assign parse_busy = !u_lz4d.u_parse.parse_ctl_idle;

  always_comb begin
    if (rst_n) begin
      if (parse_busy) begin
        assert (u_lz4d.busy_q && !u_lz4d.freed_q);
        assert (u_lz4d.u_parse.buf_q == u_lz4d.rec_buf_q);
        assert (u_lz4d.u_parse.words_stored_q == words_q[u_lz4d.rec_buf_q]);
      end
      if (u_lz4d.busy_q && !u_lz4d.freed_q) assert (held_q[u_lz4d.rec_buf_q]);
      assert ((held_q == '0) || (u_lz4d.busy_q && !u_lz4d.freed_q));
      assert (held_q != 2'b11);
    end
  end

  // ==========================================================================
  // Status latency
  // ==========================================================================

`ifdef ADE_FV_STATUS
  // A failed or raw record sends its first beat STATUS_LAT cycles after its
  // release, unless a zeroize ends it
  localparam int AGE_W = $clog2(ade_lz4d_pkg::STATUS_LAT + 2);

  // The smallest bucket is 64 bytes, so every release names a stored payload
  always_comb begin
    if (rst_n && obuf_lz4d_rel_valid) assume (obuf_lz4d_rel.payload_len >= BKT_LEN_W'(61));
  end

  logic             status_wait_q;
  logic             status_killed_q;
  logic [AGE_W-1:0] status_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_wait_q   <= 1'b0;
      status_killed_q <= 1'b0;
      status_age_q    <= '0;
    end else if (rel_fire) begin
      status_wait_q   <= (u_lz4d.rel_err != ERR_OK) || (obuf_lz4d_rel.flag == FLAG_RAW);
      status_killed_q <= 1'b0;
      status_age_q    <= AGE_W'(1);
    end else if (status_wait_q) begin
      if (open_out_tvalid) status_wait_q <= 1'b0;
      if (u_lz4d.rec_kill) status_killed_q <= 1'b1;
      if (status_age_q <= AGE_W'(ade_lz4d_pkg::STATUS_LAT)) begin
        status_age_q <= status_age_q + AGE_W'(1);
      end
    end
  end

  always_comb begin
    if (rst_n && status_wait_q && !status_killed_q) begin
      assert (status_age_q <= AGE_W'(ade_lz4d_pkg::STATUS_LAT));
      if (open_out_tvalid) assert (status_age_q == AGE_W'(ade_lz4d_pkg::STATUS_LAT));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (status_wait_q && open_out_tvalid && !open_out_tuser && open_out_tlast &&
             (open_out_tkeep == 8'h01));
      cover (status_wait_q && open_out_tvalid && !open_out_tuser && open_out_tlast &&
             (open_out_tkeep == 8'h00));
    end
  end
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      cover (lz4d_obuf_rd_valid && lz4d_obuf_rd_buf && (lz4d_obuf_rd_addr == WORD_W'(2)));
      cover (lz4d_obuf_free_valid && lz4d_obuf_free_buf);
    end
  end

endmodule
