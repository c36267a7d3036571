// ============================================================================
// ade_dfl_enc_pack.sv : bit accumulator and deflate output
// ============================================================================

module ade_dfl_enc_pack
  import ade_dfl_pkg::*;
  import ade_dfl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   chunk_valid,
    output logic   chunk_ready,
    input  chunk_t chunk,

    output logic        deflate_out_tvalid,
    input  logic        deflate_out_tready,
    output logic [63:0] deflate_out_tdata,
    output logic [ 7:0] deflate_out_tkeep,
    output logic        deflate_out_tlast,
    output logic        deflate_out_tuser,

    output logic                 enc_ctl_done,
    output logic [OUT_CNT_W-1:0] enc_ctl_out_bytes
);

  localparam int ACC_W = 256;
  localparam int FILL_W = 9;
  localparam int BEAT_W = 64 + 8 + 2;

  typedef enum logic [1:0] {
    PK_RUN,
    PK_FLUSH,
    PK_ABORT
  } pack_state_e;

  pack_state_e                 state_q;
  logic        [    ACC_W-1:0] acc_q;
  logic        [   FILL_W-1:0] fill_q;

  logic                        beat_ready;
  logic                        beat_valid;
  logic        [         63:0] beat_data;
  logic        [          7:0] beat_keep;
  logic                        beat_last;
  logic                        beat_user;

  logic                        emit_full;
  logic                        take;
  logic        [   FILL_W-1:0] base_raw;
  logic        [   FILL_W-1:0] base;
  logic        [   FILL_W-1:0] kept;
  logic        [    ACC_W-1:0] acc_shifted;
  logic        [    ACC_W-1:0] keep_mask;
  logic        [          3:0] tail_bytes;

  logic                        port_take_q;
  logic                        port_last_q;
  logic        [          3:0] port_bytes;
  logic        [          3:0] port_bytes_q;
  logic        [OUT_CNT_W-1:0] sent_bytes_q;

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  // A full beat leaves only while more than 64 bits wait, so the last bits of
  // a packet are always in the accumulator when its flush chunk arrives.
  assign chunk_ready = (state_q == PK_RUN) && (fill_q <= FILL_W'(128));
  assign take        = chunk_valid && chunk_ready;

  always_comb begin
    emit_full = 1'b0;
    case (state_q)
      PK_RUN:   emit_full = beat_ready && (fill_q > FILL_W'(64));
      PK_FLUSH: emit_full = beat_ready && (fill_q > FILL_W'(64));
      PK_ABORT: emit_full = beat_ready && (fill_q >= FILL_W'(64));
      default:  ;
    endcase
  end

  assign acc_shifted = emit_full ? (acc_q >> 64) : acc_q;
  assign base_raw    = emit_full ? fill_q - FILL_W'(64) : fill_q;
  assign base        = chunk.align ? ((base_raw + FILL_W'(7)) & ~FILL_W'(7)) : base_raw;
  assign kept        = base_raw & ~FILL_W'(7);
  assign keep_mask   = ~({ACC_W{1'b1}} << kept);
  assign tail_bytes  = fill_q[6:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PK_RUN;
      fill_q  <= '0;
      acc_q   <= '0;
    end else begin
      case (state_q)
        PK_RUN: begin
          if (take && chunk.fail) begin
            acc_q   <= acc_shifted & keep_mask;
            fill_q  <= kept;
            state_q <= PK_ABORT;
          end else if (take) begin
            acc_q  <= acc_shifted | (ACC_W'(chunk.data) << base);
            fill_q <= base + FILL_W'(chunk.len);
            if (chunk.flush) state_q <= PK_FLUSH;
          end else begin
            acc_q  <= acc_shifted;
            fill_q <= base_raw;
          end
        end
        PK_FLUSH: begin
          if (emit_full) begin
            acc_q  <= acc_shifted;
            fill_q <= base_raw;
          end else if (beat_ready) begin
            acc_q   <= '0;
            fill_q  <= '0;
            state_q <= PK_RUN;
          end
        end
        PK_ABORT: begin
          if (emit_full) begin
            acc_q  <= acc_shifted;
            fill_q <= base_raw;
          end else if (beat_ready) begin
            acc_q  <= '0;
            fill_q <= '0;
            if (fill_q == '0) state_q <= PK_RUN;
          end
        end
        default: state_q <= PK_RUN;
      endcase
    end
  end

  // ==========================================================================
  // Beats
  // ==========================================================================

  // A flush ends with the partial beat. An abort sends its partial beat, if
  // any, and then the error beat.
  always_comb begin
    beat_valid = emit_full;
    beat_data  = acc_q[63:0];
    beat_keep  = 8'hFF;
    beat_last  = 1'b0;
    beat_user  = 1'b0;
    if (!emit_full && beat_ready) begin
      case (state_q)
        PK_FLUSH: begin
          beat_valid = 1'b1;
          beat_keep  = 8'hFF >> (4'd8 - tail_bytes);
          beat_last  = 1'b1;
        end
        PK_ABORT: begin
          beat_valid = 1'b1;
          if (fill_q != '0) begin
            beat_keep = 8'hFF >> (4'd8 - tail_bytes);
          end else begin
            beat_data = '0;
            beat_keep = '0;
            beat_last = 1'b1;
            beat_user = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // A two-entry queue holds the beat, so the port is driven from flops and
  // a beat still leaves in every cycle.
  logic [BEAT_W-1:0] port_beat;

  ade_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  ({beat_user, beat_last, beat_keep, beat_data}),
      .out_valid(deflate_out_tvalid),
      .out_ready(deflate_out_tready),
      .out_data (port_beat),
      // The FIFO checker covers the count.
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {deflate_out_tuser, deflate_out_tlast, deflate_out_tkeep, deflate_out_tdata} = port_beat;

  // ==========================================================================
  // Output byte count
  // ==========================================================================

  // Bytes are counted a cycle after each beat leaves, so the count's adder
  // starts from flops. The done pulse therefore follows the last beat by two
  // cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_take_q <= 1'b0;
      port_last_q <= 1'b0;
    end else begin
      port_take_q <= deflate_out_tvalid && deflate_out_tready;
      port_last_q <= deflate_out_tlast;
    end
  end

  always_comb begin
    port_bytes = '0;
    for (int lane = 0; lane < 8; lane++) port_bytes += 4'(deflate_out_tkeep[lane]);
  end

  always_ff @(posedge clk) begin
    port_bytes_q <= port_bytes;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_bytes_q      <= '0;
      enc_ctl_done      <= 1'b0;
      enc_ctl_out_bytes <= '0;
    end else begin
      enc_ctl_done <= port_take_q && port_last_q;
      if (port_take_q && port_last_q) begin
        sent_bytes_q      <= '0;
        enc_ctl_out_bytes <= sent_bytes_q + OUT_CNT_W'(port_bytes_q);
      end else if (port_take_q) begin
        sent_bytes_q <= sent_bytes_q + OUT_CNT_W'(port_bytes_q);
      end
    end
  end

endmodule
