// ============================================================================
// ade_dfl_tree_seq.sv : tree builder block steps and block type
// ============================================================================

module ade_dfl_tree_seq
  import ade_dfl_pkg::*;
  import ade_dfl_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block buffer
    input  logic      blk_tree_valid,
    output logic      blk_tree_ready,
    input  blk_desc_t blk_tree_desc,
    output logic      tree_blk_count_buf,

    // Encoder descriptor and table sets
    output logic            tree_enc_valid,
    input  logic            tree_enc_ready,
    output enc_desc_t       tree_enc_desc,
    input  logic            enc_tree_set_free,
    input  logic            enc_tree_set_free_id,
    output logic            table_set,
    output logic      [1:0] set_busy,

    // Steps
    output state_e             state,
    output logic   [SYM_W-1:0] index,
    output logic               build_start,
    output logic               clen_start,
    output logic               replay,
    output logic               replay_start,

    // Step results
    input logic lit_done,
    input logic dist_done,
    input logic scan_prod_valid,
    input logic walk_last,
    input logic rle_idle,
    input logic clen_done,
    input logic wr_en,
    input logic hdr_valid,

    // Sizes
    input logic [SIZE_W-1:0] fixed_acc,
    input logic [SIZE_W-1:0] extra_acc,
    input logic [SIZE_W-1:0] dyn_acc,
    input logic [SIZE_W-1:0] head_bits,
    input logic [       4:0] hclen,
    input logic [ RLE_W-1:0] rle_count
);

  localparam int SETTLE_CYCLES = 2;

  state_e                   state_q;
  blk_desc_t                desc_q;
  logic                     count_buf_q;
  logic      [         1:0] settle_q;
  logic      [   SYM_W-1:0] index_q;
  logic                     take_desc;
  logic                     offer_done;
  logic                     replay_q;

  // Table sets and stream position
  logic                     set_q;
  logic      [         1:0] set_busy_q;
  logic      [         2:0] bit_pos_q;

  // Sizes and choice
  logic      [  SIZE_W-1:0] dyn_head_q;
  logic      [  SIZE_W-1:0] dyn_body_q;
  logic      [  SIZE_W-1:0] fixed_bits_q;
  logic      [  SIZE_W-1:0] stored_bits_q;
  logic      [  SIZE_W-1:0] dyn_bits;
  logic                     pick_stored;
  logic      [         2:0] stored_pad;
  logic                     pick_fixed;
  btype_e                   btype_q;
  logic      [         2:0] chosen_low_q;
  logic      [HDR_ADDR_W:0] hdr_count_q;

  // ==========================================================================
  // Control
  // ==========================================================================

  assign take_desc  = (state_q == S_IDLE) && blk_tree_valid;
  assign offer_done = tree_enc_valid && tree_enc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= S_IDLE;
      settle_q <= '0;
      index_q  <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (blk_tree_valid) begin
            state_q  <= blk_tree_desc.abort ? S_OFFER : S_SETTLE;
            settle_q <= '0;
          end
        end

        // The counts of the newly named buffer settle before the first read
        S_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == 2'(SETTLE_CYCLES - 1)) begin
            state_q <= S_SCAN;
            index_q <= '0;
          end
        end

        S_SCAN: begin
          index_q <= index_q + 1'b1;
          if (index_q == SYM_W'(LITLEN_SYMS - 1)) state_q <= S_BUILD;
        end

        S_BUILD: begin
          if (lit_done && dist_done && !set_busy_q[set_q] && !scan_prod_valid) begin
            state_q <= S_WALK;
            index_q <= '0;
          end
        end

        S_WALK: begin
          index_q <= index_q + 1'b1;
          if (index_q == SYM_W'(WALK_SYMS - 1)) state_q <= S_WALK_END;
        end

        S_WALK_END: if (walk_last) state_q <= S_RLE_FLUSH;

        S_RLE_FLUSH: state_q <= S_RLE_DRAIN;

        S_RLE_DRAIN: begin
          if (rle_idle) state_q <= replay_q ? S_OFFER : S_CLEN;
        end

        S_CLEN: if (clen_done) state_q <= S_SUM;

        S_SUM: state_q <= S_CHOOSE;

        S_CHOOSE: begin
          index_q <= '0;
          if (pick_stored) state_q <= S_OFFER;
          else if (pick_fixed) state_q <= S_FIXED;
          else state_q <= S_HEADER;
        end

        S_FIXED: begin
          index_q <= index_q + 1'b1;
          if (index_q == SYM_W'(WALK_SYMS - 1)) state_q <= S_OFFER;
        end

        // The run-length symbols follow from a second walk
        S_HEADER: begin
          index_q <= index_q + 1'b1;
          if (replay_start) begin
            state_q <= S_WALK;
            index_q <= '0;
          end
        end

        S_OFFER: if (offer_done) state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_buf_q <= 1'b0;
    end else if (take_desc && !blk_tree_desc.abort) begin
      count_buf_q <= blk_tree_desc.buffer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (take_desc) begin
      desc_q <= blk_tree_desc;
    end
  end

  assign blk_tree_ready     = (state_q == S_IDLE);
  assign tree_blk_count_buf = count_buf_q;
  assign build_start        = (state_q == S_SETTLE) && (settle_q == 2'(SETTLE_CYCLES - 1));
  assign clen_start         = (state_q == S_RLE_DRAIN) && rle_idle && !replay_q;
  assign replay_start       = (state_q == S_HEADER) && (index_q == SYM_W'(hclen));

  // A dynamic block walks a second time to write its run-length symbols
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
    end else if (take_desc) begin
      replay_q <= 1'b0;
    end else if (replay_start) begin
      replay_q <= 1'b1;
    end
  end

  assign state  = state_q;
  assign index  = index_q;
  assign replay = replay_q;

  // ==========================================================================
  // Table sets and stream position
  // ==========================================================================

  // Every descriptor, abort included, takes the next set and waits for it
  // to be free. The bit position restarts after a final or abort descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q      <= 1'b0;
      set_busy_q <= '0;
      bit_pos_q  <= '0;
    end else begin
      if (enc_tree_set_free) set_busy_q[enc_tree_set_free_id] <= 1'b0;
      if (offer_done) begin
        set_busy_q[set_q] <= 1'b1;
        set_q             <= !set_q;
        if (desc_q.abort || desc_q.final_blk) bit_pos_q <= '0;
        else bit_pos_q <= bit_pos_q + chosen_low_q;
      end
    end
  end

  assign table_set = set_q;
  assign set_busy  = set_busy_q;

  // ==========================================================================
  // Sizes and choice
  // ==========================================================================

  // Stored: 3 + pad to a byte + 32 + 8B. Fixed and dynamic add the extra
  // bits once.
  always_ff @(posedge clk) begin
    if (state_q == S_SUM) begin
      dyn_head_q <= SIZE_W'(17) + head_bits;
      dyn_body_q <= dyn_acc + extra_acc;
      fixed_bits_q <= SIZE_W'(3) + fixed_acc;
      stored_bits_q <= SIZE_W'(35) + SIZE_W'(stored_pad) + SIZE_W'({desc_q.bytes, 3'b000});
    end
  end

  assign stored_pad = 3'd5 - bit_pos_q;

  // Stored wins every tie, then fixed
  assign dyn_bits    = dyn_head_q + dyn_body_q;
  assign pick_stored = (stored_bits_q <= fixed_bits_q) && (stored_bits_q <= dyn_bits);
  assign pick_fixed  = (fixed_bits_q <= dyn_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btype_q      <= BTYPE_STORED;
      chosen_low_q <= '0;
      hdr_count_q  <= '0;
    end else if (state_q == S_CHOOSE) begin
      if (pick_stored) begin
        btype_q      <= BTYPE_STORED;
        chosen_low_q <= 3'(stored_bits_q);
        hdr_count_q  <= '0;
      end else if (pick_fixed) begin
        btype_q      <= BTYPE_FIXED;
        chosen_low_q <= 3'(fixed_bits_q);
        hdr_count_q  <= '0;
      end else begin
        btype_q      <= BTYPE_DYNAMIC;
        chosen_low_q <= 3'(dyn_bits);
        hdr_count_q  <= (HDR_ADDR_W + 1)'(hclen) + (HDR_ADDR_W + 1)'(rle_count) + 1'b1;
      end
    end else if (take_desc) begin
      btype_q      <= BTYPE_STORED;
      chosen_low_q <= '0;
      hdr_count_q  <= '0;
    end
  end

  // ==========================================================================
  // Encoder descriptor
  // ==========================================================================

  // The descriptor waits for the last table write to leave the port
  assign tree_enc_valid = (state_q == S_OFFER) && !set_busy_q[set_q] && !wr_en && !hdr_valid;

  always_comb begin
    tree_enc_desc           = '0;
    tree_enc_desc.set       = set_q;
    tree_enc_desc.buffer    = desc_q.buffer;
    tree_enc_desc.btype     = btype_q;
    tree_enc_desc.final_blk = desc_q.final_blk;
    tree_enc_desc.abort     = desc_q.abort;
    tree_enc_desc.bytes     = desc_q.bytes;
    tree_enc_desc.seq_count = desc_q.seq_count;
    tree_enc_desc.hdr_count = hdr_count_q;
  end

endmodule
