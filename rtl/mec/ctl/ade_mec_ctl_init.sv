// ============================================================================
// ade_mec_ctl_init.sv : INIT key setup sequence
// ============================================================================

module ade_mec_ctl_init
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic start,

    // Keys from the key store
    input logic             keys_256,
    input logic [KEY_W-1:0] k1,
    input logic [KEY_W-1:0] k2,
    input logic [KEY_W-1:0] k3,
    input logic [BLK_W-1:0] nonce,

    // Round keys and powers of H
    output logic        rk_write_valid,
    output rk_write_t   rk_write,
    output logic        hpow_write_valid,
    output hpow_write_t hpow_write,

    output logic busy,
    output logic finish
);

  // AES runs in order. KM and H come first, so the powers of H are computed
  // while the XTS keys expand.
  typedef enum logic [2:0] {
    RUN_KM_LO = 3'd0,
    RUN_KM_HI = 3'd1,
    RUN_HASH  = 3'd2,
    RUN_K1    = 3'd3,
    RUN_K2    = 3'd4,
    RUN_END   = 3'd5
  } run_e;

  localparam int JOBS = 6;
  localparam int JOB_W = $clog2(JOBS);

  // GHASH length block: len(A) in bits, 64-bit big-endian in bytes 0 to 7,
  // and len(C) = 0
  function automatic logic [BLK_W-1:0] len_block(logic [63:0] aad_bits);
    logic [BLK_W-1:0] block;
    block = '0;
    for (int byte_idx = 0; byte_idx < 8; byte_idx++) begin
      block[8*byte_idx+:8] = aad_bits[8*(7-byte_idx)+:8];
    end
    return block;
  endfunction

  localparam logic [BLK_W-1:0] LenLine = len_block(64'd512);
  localparam logic [BLK_W-1:0] LenNode = len_block(64'd448);

  // ==========================================================================
  // AES runs
  // ==========================================================================

  logic             active_q;
  run_e             run_q;
  logic             issued_q;
  logic [KEY_W-1:0] km_q;
  logic [BLK_W-1:0] h_q;

  logic             aes_start;
  logic [KEY_W-1:0] aes_key;
  logic [BLK_W-1:0] aes_block;
  logic             aes_rk_valid;
  logic [      3:0] aes_rk_round;
  logic [BLK_W-1:0] aes_rk_key;
  logic             aes_busy;
  logic             aes_done;
  logic [BLK_W-1:0] aes_result;
  run_e             run_next;

  assign aes_start = active_q && !issued_q && (run_q != RUN_END);

  always_comb begin
    aes_key   = '0;
    aes_block = '0;
    case (run_q)
      RUN_KM_LO: begin
        aes_key   = k3;
        aes_block = nonce;
      end
      RUN_KM_HI: begin
        aes_key   = k3;
        aes_block = nonce ^ {8'h01, 120'd0};
      end
      RUN_HASH: aes_key = km_q;
      RUN_K1:   aes_key = k1;
      RUN_K2:   aes_key = k2;
      default:  aes_key = '0;
    endcase
  end

  always_comb begin
    case (run_q)
      RUN_KM_LO: run_next = keys_256 ? RUN_KM_HI : RUN_HASH;
      RUN_KM_HI: run_next = RUN_HASH;
      RUN_HASH:  run_next = RUN_K1;
      RUN_K1:    run_next = RUN_K2;
      default:   run_next = RUN_END;
    endcase
  end

  ade_mec_ctl_aes u_aes (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (aes_start),
      .key_256 (keys_256),
      .key     (aes_key),
      .block   (aes_block),
      .rk_valid(aes_rk_valid),
      .rk_round(aes_rk_round),
      .rk_key  (aes_rk_key),
      .busy    (aes_busy),
      .done    (aes_done),
      .result  (aes_result)
  );

  // ==========================================================================
  // Powers of H
  // ==========================================================================

  // Jobs 0 to 3 multiply the previous product by H, jobs 4 and 5 the length
  // blocks. Each job starts in the cycle the one before it finishes.
  logic             mul_kick_q;
  logic             mul_run_q;
  logic [JOB_W-1:0] job_q;
  logic             powers_done_q;

  logic             mul_start;
  logic [BLK_W-1:0] mul_x;
  logic             mul_busy;
  logic             mul_done;
  logic [BLK_W-1:0] mul_product;
  logic             job_last;

  assign job_last  = (job_q == JOB_W'(JOBS - 1));
  assign mul_start = mul_kick_q || (mul_done && !job_last);

  always_comb begin
    mul_x = mul_product;
    if (mul_kick_q) mul_x = h_q;
    else if (job_q == JOB_W'(3)) mul_x = LenLine;
    else if (job_q == JOB_W'(4)) mul_x = LenNode;
  end

  ade_mec_ctl_gfmul u_gfmul (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (mul_start),
      .x      (mul_x),
      .y      (h_q),
      .busy   (mul_busy),
      .done   (mul_done),
      .product(mul_product)
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic all_done;

  assign all_done = active_q && (run_q == RUN_END) && powers_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      run_q         <= RUN_KM_LO;
      issued_q      <= 1'b0;
      km_q          <= '0;
      h_q           <= '0;
      mul_kick_q    <= 1'b0;
      mul_run_q     <= 1'b0;
      job_q         <= '0;
      powers_done_q <= 1'b0;
    end else if (clear || all_done) begin
      active_q      <= 1'b0;
      run_q         <= RUN_KM_LO;
      issued_q      <= 1'b0;
      km_q          <= '0;
      h_q           <= '0;
      mul_kick_q    <= 1'b0;
      mul_run_q     <= 1'b0;
      job_q         <= '0;
      powers_done_q <= 1'b0;
    end else if (start && !active_q) begin
      active_q <= 1'b1;
      run_q    <= RUN_KM_LO;
      issued_q <= 1'b0;
    end else begin
      if (aes_start) issued_q <= 1'b1;

      if (aes_done) begin
        issued_q <= 1'b0;
        run_q    <= run_next;
        case (run_q)
          RUN_KM_LO: km_q[127:0] <= aes_result;
          RUN_KM_HI: km_q[255:128] <= aes_result;
          RUN_HASH: begin
            h_q        <= aes_result;
            km_q       <= '0;
            mul_kick_q <= 1'b1;
          end
          default:   ;
        endcase
      end

      if (mul_kick_q) begin
        mul_kick_q <= 1'b0;
        mul_run_q  <= 1'b1;
        job_q      <= '0;
      end else if (mul_done) begin
        if (job_last) begin
          mul_run_q     <= 1'b0;
          powers_done_q <= 1'b1;
        end else begin
          job_q <= job_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    rk_write_valid = 1'b0;
    rk_write.sel   = RK_NONE;
    rk_write.round = aes_rk_round;
    rk_write.key   = aes_rk_key;
    case (run_q)
      RUN_HASH: rk_write.sel = RK_KM;
      RUN_K1:   rk_write.sel = RK_K1;
      RUN_K2:   rk_write.sel = RK_K2;
      default:  rk_write.sel = RK_NONE;
    endcase
    if (rk_write.sel != RK_NONE) rk_write_valid = aes_rk_valid;
    else rk_write.key = '0;
  end

  assign hpow_write_valid = mul_done;
  assign hpow_write.sel   = hpow_sel_e'(job_q);
  assign hpow_write.value = mul_product;

  assign busy             = active_q || aes_busy || mul_busy || mul_run_q;
  assign finish           = all_done;

endmodule
