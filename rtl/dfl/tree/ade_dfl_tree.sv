// ============================================================================
// ade_dfl_tree.sv : DEFLATE tree builder, codes, header and block type
// ============================================================================

module ade_dfl_tree
  import ade_dfl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block buffer
    input  logic                                   blk_tree_valid,
    output logic                                   blk_tree_ready,
    input  blk_desc_t                              blk_tree_desc,
    output logic                                   tree_blk_count_buf,
    input  logic      [LITLEN_SYMS-1:0][CNT_W-1:0] blk_tree_litlen_count,
    input  logic      [  DIST_SYMS-1:0][CNT_W-1:0] blk_tree_dist_count,

    // Encoder tables and descriptors
    output logic                        tree_enc_wr_en,
    output logic                        tree_enc_wr_set,
    output table_e                      tree_enc_wr_table,
    output logic      [            8:0] tree_enc_wr_addr,
    output logic      [     CODE_W-1:0] tree_enc_wr_code,
    output logic      [CODE_BITS_W-1:0] tree_enc_wr_bits,
    output logic                        tree_enc_valid,
    input  logic                        tree_enc_ready,
    output enc_desc_t                   tree_enc_desc,
    input  logic                        enc_tree_set_free,
    input  logic                        enc_tree_set_free_id
);

  localparam int SYM_W = 9;
  localparam int DSYM_W = 5;
  localparam int RLE_W = $clog2(LITLEN_SYMS + DIST_SYMS + 1);
  localparam int SIZE_W = 20;
  localparam int WALK_SYMS = LITLEN_SYMS + DIST_SYMS;
  localparam int SETTLE_CYCLES = 2;

  typedef enum logic [3:0] {
    S_IDLE,
    S_SETTLE,
    S_SCAN,
    S_BUILD,
    S_WALK,
    S_WALK_END,
    S_RLE_FLUSH,
    S_RLE_DRAIN,
    S_CLEN,
    S_SUM,
    S_CHOOSE,
    S_FIXED,
    S_HEADER,
    S_OFFER
  } state_e;

  typedef enum logic {
    HDR_FIRST,
    HDR_CLEN
  } hdr_kind_e;

  state_e                                 state_q;
  blk_desc_t                              desc_q;
  logic                                   count_buf_q;
  logic      [            1:0]            settle_q;
  logic      [      SYM_W-1:0]            index_q;
  logic                                   take_desc;
  logic                                   offer_done;

  // Table sets and stream position
  logic                                   set_q;
  logic      [            1:0]            set_busy_q;
  logic      [            2:0]            bit_pos_q;

  // Count reads
  logic      [      SYM_W-1:0]            lit_index;
  logic      [     DSYM_W-1:0]            dist_index;
  logic                                   dist_index_ok;
  logic      [LITLEN_SYMS-1:0]            lit_select_q;
  logic      [  DIST_SYMS-1:0]            dist_select_q;
  logic      [      CNT_W-1:0]            lit_count_q;
  logic      [      CNT_W-1:0]            dist_count_q;

  // Scan pipeline
  logic                                   scan_read_q;
  logic      [      SYM_W-1:0]            scan_read_sym_q;
  logic                                   scan_valid_q;
  logic      [      SYM_W-1:0]            scan_sym_q;
  logic                                   scan_prod_valid_q;
  logic      [            3:0]            lit_cost_q;
  logic      [            3:0]            lit_extra_q;
  logic      [            4:0]            dist_cost_q;
  logic      [            3:0]            dist_extra_q;
  logic      [     SIZE_W-1:0]            prod_lit_fixed_q;
  logic      [     SIZE_W-1:0]            prod_dist_fixed_q;
  logic      [     SIZE_W-1:0]            prod_lit_extra_q;
  logic      [     SIZE_W-1:0]            prod_dist_extra_q;
  logic      [     SIZE_W-1:0]            fixed_acc_q;
  logic      [     SIZE_W-1:0]            extra_acc_q;

  // Builders
  logic                                   build_start;
  logic                                   clen_start;
  logic                                   lit_done;
  logic                                   dist_done;
  logic                                   clen_done;
  logic      [      SYM_W-1:0]            lit_top;
  logic      [     DSYM_W-1:0]            dist_top;
  logic                                   lit_walk;
  logic                                   dist_walk;
  logic                                   lit_code_valid;
  logic                                   dist_code_valid;
  logic      [            3:0]            lit_len;
  logic      [            3:0]            dist_len;
  logic      [           14:0]            lit_code;
  logic      [           14:0]            dist_code;

  // Walk pipeline
  logic                                   walk1_valid_q;
  logic                                   walk1_dist_q;
  logic      [      SYM_W-1:0]            walk1_sym_q;
  logic                                   walk2_valid_q;
  logic                                   walk2_dist_q;
  logic      [      SYM_W-1:0]            walk2_sym_q;
  logic      [      CNT_W-1:0]            walk2_count_q;
  logic      [            3:0]            walk_len;
  logic      [           14:0]            walk_code;
  logic                                   walk_last;
  logic                                   walk_mid_valid_q;
  logic                                   walk_mid_dist_q;
  logic      [      SYM_W-1:0]            walk_mid_sym_q;
  logic                                   walk_prod_valid_q;
  logic      [     SIZE_W-1:0]            walk_prod_q;
  logic      [     SIZE_W-1:0]            dyn_acc_q;
  logic      [            9:0]            hlit_q;
  logic      [            5:0]            hdist_q;

  // Run-length coding
  logic                                   rle_len_valid;
  logic                                   rle_flush;
  logic                                   rle_idle;
  logic      [  CLEN_SYMS-1:0][RLE_W-1:0] clen_count;
  logic      [      RLE_W-1:0]            rle_count;
  logic      [      RLE_W-1:0]            rle_out_index;
  logic                                   rle_out_valid;
  logic                                   replay_q;
  logic                                   replay_start;
  logic                                   run_write;
  logic      [            4:0]            rle_out_sym;
  logic      [            6:0]            rle_out_extra;

  // Code-length code
  logic      [            6:0]            run_code;
  logic      [            2:0]            run_len;
  logic      [            4:0]            hclen;
  logic      [     SIZE_W-1:0]            head_bits;
  logic      [            2:0]            order_len;

  // Sizes and choice
  logic      [     SIZE_W-1:0]            dyn_head_q;
  logic      [     SIZE_W-1:0]            dyn_body_q;
  logic      [     SIZE_W-1:0]            fixed_bits_q;
  logic      [     SIZE_W-1:0]            stored_bits_q;
  logic      [     SIZE_W-1:0]            dyn_bits;
  logic                                   pick_stored;
  logic      [            2:0]            stored_pad;
  logic                                   pick_fixed;
  logic      [     DSYM_W-1:0]            fixed_dist;
  btype_e                                 btype_q;
  logic      [            2:0]            chosen_low_q;
  logic      [   HDR_ADDR_W:0]            hdr_count_q;

  // Header pipeline
  logic                                   hdr1_valid_q;
  hdr_kind_e                              hdr1_kind_q;
  logic      [            8:0]            hdr1_addr_q;
  logic      [            2:0]            hdr1_clen_q;
  hdr_kind_e                              hdr_kind;
  logic      [            4:0]            hdr_order_index;

  // Table write port
  logic                                   wr_en_q;
  table_e                                 wr_table_q;
  logic      [            8:0]            wr_addr_q;
  logic      [     CODE_W-1:0]            wr_code_q;
  logic      [CODE_BITS_W-1:0]            wr_bits_q;

  // ==========================================================================
  // Alphabet facts
  // ==========================================================================

  function automatic logic [3:0] lit_extra_bits(logic [SYM_W-1:0] sym);
    logic [SYM_W-1:0] offset;
    offset = sym - SYM_W'(261);
    if (sym >= SYM_W'(265) && sym <= SYM_W'(284)) return 4'(offset >> 2);
    return 4'd0;
  endfunction

  function automatic logic [3:0] dist_extra_bits(logic [DSYM_W-1:0] sym);
    if (sym < DSYM_W'(4)) return 4'd0;
    return 4'((sym >> 1) - 1'b1);
  endfunction

  function automatic logic [3:0] lit_fixed_len(logic [SYM_W-1:0] sym);
    if (sym < SYM_W'(144)) return 4'd8;
    if (sym < SYM_W'(256)) return 4'd9;
    if (sym < SYM_W'(280)) return 4'd7;
    return 4'd8;
  endfunction

  // Fixed literal/length code, bit-reversed
  function automatic logic [8:0] lit_fixed_code(logic [SYM_W-1:0] sym);
    logic [8:0] code;
    logic [8:0] reversed;
    logic [3:0] len;
    len = lit_fixed_len(sym);
    if (sym < SYM_W'(144)) code = 9'h030 + 9'(sym);
    else if (sym < SYM_W'(256)) code = 9'h190 + 9'(sym - SYM_W'(144));
    else if (sym < SYM_W'(280)) code = 9'(sym - SYM_W'(256));
    else code = 9'h0C0 + 9'(sym - SYM_W'(280));
    for (int i = 0; i < 9; i++) reversed[i] = code[8-i];
    return reversed >> (4'd9 - len);
  endfunction

  function automatic logic [2:0] run_extra_bits(logic [4:0] sym);
    case (sym)
      5'd16:   return 3'd2;
      5'd17:   return 3'd3;
      5'd18:   return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================

  assign take_desc  = (state_q == S_IDLE) && blk_tree_valid;
  assign offer_done = tree_enc_valid && tree_enc_ready;
  assign walk_last  = walk2_valid_q && walk2_dist_q && (walk2_sym_q == SYM_W'(DIST_SYMS - 1));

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
          if (lit_done && dist_done && !set_busy_q[set_q] && !scan_prod_valid_q) begin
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

  // ==========================================================================
  // Count reads
  // ==========================================================================

  always_comb begin
    lit_index     = (index_q < SYM_W'(LITLEN_SYMS)) ? index_q : '0;
    dist_index    = '0;
    dist_index_ok = 1'b0;
    if (state_q == S_WALK && index_q >= SYM_W'(LITLEN_SYMS)) begin
      dist_index    = DSYM_W'(index_q - SYM_W'(LITLEN_SYMS));
      dist_index_ok = 1'b1;
    end else if (state_q == S_SCAN && index_q < SYM_W'(DIST_SYMS)) begin
      dist_index    = DSYM_W'(index_q);
      dist_index_ok = 1'b1;
    end
  end

  // The index is decoded into a registered one-hot select a cycle ahead,
  // which keeps the decoder off the path through the count multiplexers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lit_select_q  <= '0;
      dist_select_q <= '0;
    end else begin
      for (int s = 0; s < LITLEN_SYMS; s++) lit_select_q[s] <= (lit_index == SYM_W'(s));
      for (int s = 0; s < DIST_SYMS; s++) begin
        dist_select_q[s] <= dist_index_ok && (dist_index == DSYM_W'(s));
      end
    end
  end

  always_ff @(posedge clk) begin
    lit_count_q  <= '0;
    dist_count_q <= '0;
    for (int s = 0; s < LITLEN_SYMS; s++) begin
      if (lit_select_q[s]) lit_count_q <= blk_tree_litlen_count[s];
    end
    for (int s = 0; s < DIST_SYMS; s++) begin
      if (dist_select_q[s]) dist_count_q <= blk_tree_dist_count[s];
    end
  end

  // ==========================================================================
  // Scan and fixed size
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_read_q       <= 1'b0;
      scan_valid_q      <= 1'b0;
      scan_prod_valid_q <= 1'b0;
    end else begin
      scan_read_q       <= (state_q == S_SCAN);
      scan_valid_q      <= scan_read_q;
      scan_prod_valid_q <= scan_valid_q;
    end
  end

  // Extra bits count the same in fixed and dynamic coding, so they are
  // summed once.
  always_ff @(posedge clk) begin
    scan_read_sym_q   <= index_q;
    scan_sym_q        <= scan_read_sym_q;
    lit_cost_q        <= lit_fixed_len(scan_read_sym_q) + lit_extra_bits(scan_read_sym_q);
    lit_extra_q       <= lit_extra_bits(scan_read_sym_q);
    dist_cost_q       <= 4'd5 + dist_extra_bits(DSYM_W'(scan_read_sym_q));
    dist_extra_q      <= dist_extra_bits(DSYM_W'(scan_read_sym_q));
    prod_lit_fixed_q  <= SIZE_W'(lit_count_q) * SIZE_W'(lit_cost_q);
    prod_lit_extra_q  <= SIZE_W'(lit_count_q) * SIZE_W'(lit_extra_q);
    prod_dist_fixed_q <= SIZE_W'(dist_count_q) * SIZE_W'(dist_cost_q);
    prod_dist_extra_q <= SIZE_W'(dist_count_q) * SIZE_W'(dist_extra_q);
    if (build_start) begin
      fixed_acc_q <= '0;
      extra_acc_q <= '0;
    end else if (scan_prod_valid_q) begin
      fixed_acc_q <= fixed_acc_q + prod_lit_fixed_q + prod_dist_fixed_q;
      extra_acc_q <= extra_acc_q + prod_lit_extra_q + prod_dist_extra_q;
    end
  end

  // ==========================================================================
  // Builders
  // ==========================================================================

  assign lit_walk  = (state_q == S_WALK) && (index_q < SYM_W'(LITLEN_SYMS));
  assign dist_walk = (state_q == S_WALK) && (index_q >= SYM_W'(LITLEN_SYMS));

  ade_dfl_tree_build #(
      .SYMS   (LITLEN_SYMS),
      .LIMIT  (LITLEN_MAX_BITS),
      .COUNT_W(CNT_W)
  ) u_lit (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start),
      .scan_valid(scan_valid_q),
      .scan_sym  (scan_sym_q),
      .scan_count(lit_count_q),
      .done      (lit_done),
      .top_sym   (lit_top),
      .walk_valid(lit_walk),
      .walk_sym  (index_q),
      .code_valid(lit_code_valid),
      .code_len  (lit_len),
      .code_bits (lit_code)
  );

  ade_dfl_tree_build #(
      .SYMS   (DIST_SYMS),
      .LIMIT  (DIST_MAX_BITS),
      .COUNT_W(CNT_W)
  ) u_dist (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start),
      .scan_valid(scan_valid_q && (scan_sym_q < SYM_W'(DIST_SYMS))),
      .scan_sym  (DSYM_W'(scan_sym_q)),
      .scan_count(dist_count_q),
      .done      (dist_done),
      .top_sym   (dist_top),
      .walk_valid(dist_walk),
      .walk_sym  (dist_index),
      .code_valid(dist_code_valid),
      .code_len  (dist_len),
      .code_bits (dist_code)
  );

  assign clen_start = (state_q == S_RLE_DRAIN) && rle_idle && !replay_q;

  ade_dfl_tree_clen #(
      .RLE_W (RLE_W),
      .SIZE_W(SIZE_W)
  ) u_clen (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (clen_start),
      .clen_count (clen_count),
      .done       (clen_done),
      .hclen      (hclen),
      .head_bits  (head_bits),
      .order_index(hdr_order_index),
      .order_len  (order_len),
      .run_sym    (rle_out_sym),
      .run_code   (run_code),
      .run_len    (run_len)
  );

  // ==========================================================================
  // Walk over both alphabets
  // ==========================================================================

  // The walk writes the dynamic codes before the block type is known. A
  // fixed block writes its codes over them, and a stored block leaves them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk1_valid_q     <= 1'b0;
      walk_mid_valid_q  <= 1'b0;
      walk2_valid_q     <= 1'b0;
      walk_prod_valid_q <= 1'b0;
    end else begin
      walk1_valid_q     <= (state_q == S_WALK);
      walk_mid_valid_q  <= walk1_valid_q;
      walk2_valid_q     <= walk_mid_valid_q;
      walk_prod_valid_q <= walk2_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk1_dist_q    <= 1'b0;
      walk1_sym_q     <= '0;
      walk_mid_dist_q <= 1'b0;
      walk_mid_sym_q  <= '0;
      walk2_dist_q    <= 1'b0;
      walk2_sym_q     <= '0;
    end else begin
      walk1_dist_q    <= dist_walk;
      walk1_sym_q     <= dist_walk ? SYM_W'(dist_index) : index_q;
      walk_mid_dist_q <= walk1_dist_q;
      walk_mid_sym_q  <= walk1_sym_q;
      walk2_dist_q    <= walk_mid_dist_q;
      walk2_sym_q     <= walk_mid_sym_q;
    end
  end

  always_ff @(posedge clk) begin
    walk2_count_q <= walk_mid_dist_q ? dist_count_q : lit_count_q;
    walk_prod_q   <= SIZE_W'(walk2_count_q) * SIZE_W'(walk_len);
    if (build_start) begin
      dyn_acc_q <= '0;
    end else if (walk_prod_valid_q && !replay_q) begin
      dyn_acc_q <= dyn_acc_q + walk_prod_q;
    end
  end

  assign walk_len  = walk2_dist_q ? dist_len : lit_len;
  assign walk_code = walk2_dist_q ? dist_code : lit_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hlit_q  <= 10'd257;
      hdist_q <= 6'd1;
    end else begin
      if (lit_done) hlit_q <= (lit_top < SYM_W'(256)) ? 10'd257 : 10'(lit_top) + 1'b1;
      if (dist_done) hdist_q <= 6'(dist_top) + 1'b1;
    end
  end

  assign rle_len_valid = walk2_valid_q &&
      (walk2_dist_q ? (6'(walk2_sym_q) < hdist_q) : (10'(walk2_sym_q) < hlit_q));
  assign rle_flush = (state_q == S_RLE_FLUSH);

  ade_dfl_tree_rle #(
      .RLE_W(RLE_W)
  ) u_rle (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start || replay_start),
      .len_valid (rle_len_valid),
      .len       (walk_len),
      .flush     (rle_flush),
      .idle      (rle_idle),
      .clen_count(clen_count),
      .rle_count (rle_count),
      .out_valid (rle_out_valid),
      .out_index (rle_out_index),
      .out_sym   (rle_out_sym),
      .out_extra (rle_out_extra)
  );

  // ==========================================================================
  // Sizes and choice
  // ==========================================================================

  // Stored: 3 + pad to a byte + 32 + 8B. Fixed and dynamic add the extra
  // bits once.
  always_ff @(posedge clk) begin
    if (state_q == S_SUM) begin
      dyn_head_q <= SIZE_W'(17) + head_bits;
      dyn_body_q <= dyn_acc_q + extra_acc_q;
      fixed_bits_q <= SIZE_W'(3) + fixed_acc_q;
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
  // Header
  // ==========================================================================

  // A second walk codes the lengths again, and each run-length symbol is
  // written as it leaves the coder. This saves a store of 316 symbols.
  always_comb begin
    hdr_kind        = (index_q == '0) ? HDR_FIRST : HDR_CLEN;
    hdr_order_index = 5'(index_q - 1'b1);
    replay_start    = (state_q == S_HEADER) && (index_q == SYM_W'(hclen));
    run_write       = replay_q && rle_out_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
    end else if (take_desc) begin
      replay_q <= 1'b0;
    end else if (replay_start) begin
      replay_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr1_valid_q <= 1'b0;
    end else begin
      hdr1_valid_q <= (state_q == S_HEADER);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr1_kind_q <= HDR_FIRST;
    end else begin
      hdr1_kind_q <= hdr_kind;
    end
  end

  always_ff @(posedge clk) begin
    hdr1_addr_q <= index_q;
    hdr1_clen_q <= order_len;
  end

  // ==========================================================================
  // Table write port
  // ==========================================================================

  assign fixed_dist = DSYM_W'(index_q - SYM_W'(LITLEN_SYMS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= (walk2_valid_q && !replay_q) || hdr1_valid_q || run_write || (state_q == S_FIXED);
    end
  end

  always_ff @(posedge clk) begin
    if (walk2_valid_q && !replay_q) begin
      wr_table_q <= walk2_dist_q ? TBL_DIST : TBL_LITLEN;
      wr_addr_q  <= walk2_sym_q;
      wr_code_q  <= CODE_W'(walk_code);
      wr_bits_q  <= CODE_BITS_W'(walk_len);
    end else if (hdr1_valid_q) begin
      wr_table_q <= TBL_HEADER;
      wr_addr_q  <= hdr1_addr_q;
      case (hdr1_kind_q)
        HDR_FIRST: begin
          wr_code_q <= CODE_W'({4'(hclen - 5'd4), 5'(hdist_q - 1'b1), 5'(hlit_q - 10'd257)});
          wr_bits_q <= CODE_BITS_W'(14);
        end
        default: begin
          wr_code_q <= CODE_W'(hdr1_clen_q);
          wr_bits_q <= CODE_BITS_W'(3);
        end
      endcase
    end else if (run_write) begin
      wr_table_q <= TBL_HEADER;
      wr_addr_q  <= 9'(hclen) + 9'(rle_out_index) + 1'b1;
      wr_code_q  <= CODE_W'(run_code) | (CODE_W'(rle_out_extra) << run_len);
      wr_bits_q  <= CODE_BITS_W'(run_len) + CODE_BITS_W'(run_extra_bits(rle_out_sym));
    end else if (index_q < SYM_W'(LITLEN_SYMS)) begin
      wr_table_q <= TBL_LITLEN;
      wr_addr_q  <= index_q;
      wr_code_q  <= CODE_W'(lit_fixed_code(index_q));
      wr_bits_q  <= CODE_BITS_W'(lit_fixed_len(index_q));
    end else begin
      wr_table_q <= TBL_DIST;
      wr_addr_q  <= index_q - SYM_W'(LITLEN_SYMS);
      for (int i = 0; i < 5; i++) wr_code_q[i] <= fixed_dist[4-i];
      wr_code_q[CODE_W-1:5] <= '0;
      wr_bits_q <= CODE_BITS_W'(5);
    end
  end

  assign tree_enc_wr_en = wr_en_q;
  assign tree_enc_wr_set = set_q;
  assign tree_enc_wr_table = wr_table_q;
  assign tree_enc_wr_addr = wr_addr_q;
  assign tree_enc_wr_code = wr_code_q;
  assign tree_enc_wr_bits = wr_bits_q;

  // ==========================================================================
  // Encoder descriptor
  // ==========================================================================

  // The descriptor waits for the last table write to leave the port
  assign tree_enc_valid = (state_q == S_OFFER) && !set_busy_q[set_q] && !wr_en_q && !hdr1_valid_q;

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
