// ============================================================================
// ade_mec_req_wcq.sv : write completion queue, B order and responses
// ============================================================================

module ade_mec_req_wcq
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic failmode,
    input logic zeroize,

    // Accepted AW; its record is the one at the tail
    output logic                     aw_room,
    output logic        [ TAG_W-1:0] aw_rec,
    input  logic                     aw_take,
    input  logic        [  ID_W-1:0] aw_id,
    input  logic        [LINE_W-1:0] aw_line,
    input  host_check_e              aw_check,

    // Write handed over by its entry
    input logic                    leave_valid,
    input logic      [  TAG_W-1:0] leave_rec,
    input logic                    leave_issued,
    input logic                    leave_fail,
    input err_code_e               leave_code,
    input logic                    leave_node,
    input logic      [LEVEL_W-1:0] leave_level,

    // Memory writes: accepted commands and responses, by record
    input logic             wcmd_take,
    input logic [TAG_W-1:0] wcmd_take_rec,
    input logic             bresp_valid,
    input logic [TAG_W-1:0] bresp_rec,
    input logic             bresp_error,

    // Host B
    output logic        b_valid,
    input  logic        b_ready,
    output host_bresp_t b,

    // Error raised with the response, and failed memory writes
    output logic                    err_valid,
    output logic                    err_decerr,
    output err_code_e               err_code,
    output logic                    err_node,
    output logic      [LEVEL_W-1:0] err_level,
    output logic      [ LINE_W-1:0] err_line,
    input  logic                    err_busy,
    output logic                    mw_valid,
    output logic      [ LINE_W-1:0] mw_line,
    input  logic                    mw_take,

    // Hazard view
    output logic [REQ_DEPTH-1:0] hz,
    output logic [   LINE_W-1:0] rec_line[REQ_DEPTH],
    output logic                 empty
);

  localparam int COUNT_W = TAG_W + 1;

  // ==========================================================================
  // Records
  // ==========================================================================

  logic        [REQ_DEPTH-1:0] valid_q;
  logic        [REQ_DEPTH-1:0] left_q;
  logic        [REQ_DEPTH-1:0] issued_q;
  logic        [REQ_DEPTH-1:0] sent_q;
  logic        [     ID_W-1:0] id_q     [REQ_DEPTH];
  logic        [   LINE_W-1:0] line_q   [REQ_DEPTH];
  host_check_e                 check_q  [REQ_DEPTH];
  logic        [REQ_DEPTH-1:0] fail_q;
  err_code_e                   code_q   [REQ_DEPTH];
  logic        [REQ_DEPTH-1:0] node_q;
  logic        [  LEVEL_W-1:0] level_q  [REQ_DEPTH];
  logic        [          1:0] due_q    [REQ_DEPTH];
  logic        [REQ_DEPTH-1:0] berr_q;
  logic        [          1:0] mw_due_q [REQ_DEPTH];

  logic        [    TAG_W-1:0] tail_q;
  logic        [    TAG_W-1:0] send_q;
  logic        [    TAG_W-1:0] retire_q;
  logic        [  COUNT_W-1:0] count_q;

  logic                        send;
  logic                        retire;
  logic        [REQ_DEPTH-1:0] mw_want;
  logic        [    TAG_W-1:0] mw_pick;

  assign aw_room = (count_q != COUNT_W'(REQ_DEPTH));
  assign aw_rec  = tail_q;
  assign empty   = (count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q   <= '0;
      send_q   <= '0;
      retire_q <= '0;
      count_q  <= '0;
    end else begin
      if (aw_take) tail_q <= tail_q + TAG_W'(1);
      if (send) send_q <= send_q + TAG_W'(1);
      if (retire) retire_q <= retire_q + TAG_W'(1);
      count_q <= count_q + COUNT_W'(aw_take) - COUNT_W'(retire);
    end
  end

  for (genvar rec = 0; rec < REQ_DEPTH; rec++) begin : g_rec

    localparam logic [TAG_W-1:0] REC = TAG_W'(rec);

    logic alloc_hit;
    logic leave_hit;
    logic cmd_hit;
    logic resp_hit;

    assign alloc_hit = aw_take && (tail_q == REC);
    assign leave_hit = leave_valid && (leave_rec == REC);
    assign cmd_hit   = wcmd_take && (wcmd_take_rec == REC);
    assign resp_hit  = bresp_valid && !zeroize && (bresp_rec == REC) && (due_q[rec] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[rec]  <= 1'b0;
        left_q[rec]   <= 1'b0;
        issued_q[rec] <= 1'b0;
        sent_q[rec]   <= 1'b0;
        fail_q[rec]   <= 1'b0;
        code_q[rec]   <= ERR_NONE;
        node_q[rec]   <= 1'b0;
        level_q[rec]  <= '0;
        due_q[rec]    <= '0;
        berr_q[rec]   <= 1'b0;
        mw_due_q[rec] <= '0;
      end else if (alloc_hit) begin
        valid_q[rec]  <= 1'b1;
        left_q[rec]   <= 1'b0;
        issued_q[rec] <= 1'b0;
        sent_q[rec]   <= 1'b0;
        fail_q[rec]   <= 1'b0;
        code_q[rec]   <= ERR_NONE;
        node_q[rec]   <= 1'b0;
        level_q[rec]  <= '0;
        due_q[rec]    <= '0;
        berr_q[rec]   <= 1'b0;
        mw_due_q[rec] <= '0;
      end else begin
        if (retire && (retire_q == REC)) valid_q[rec] <= 1'b0;
        if (send && (send_q == REC)) sent_q[rec] <= 1'b1;
        if (leave_hit) begin
          left_q[rec]   <= 1'b1;
          issued_q[rec] <= leave_issued;
          fail_q[rec]   <= leave_fail;
          code_q[rec]   <= leave_code;
          node_q[rec]   <= leave_node;
          level_q[rec]  <= leave_level;
        end
        if (cmd_hit != resp_hit) begin
          due_q[rec] <= cmd_hit ? due_q[rec] + 2'd1 : due_q[rec] - 2'd1;
        end
        if (resp_hit && bresp_error) berr_q[rec] <= 1'b1;
        if ((resp_hit && bresp_error && !failmode) != (mw_take && (mw_pick == REC))) begin
          mw_due_q[rec] <= (resp_hit && bresp_error && !failmode) ? mw_due_q[rec] + 2'd1 :
              mw_due_q[rec] - 2'd1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_hit) begin
        id_q[rec]    <= aw_id;
        line_q[rec]  <= aw_line;
        check_q[rec] <= aw_check;
      end
    end

    // The line stays a hazard until the B is sent and every memory write
    // has returned. A write that was never issued (refused, or answered
    // during a lock) makes no access and is no hazard. Counted as one, a
    // refused write would wait for its B behind writes that wait for it.
    assign hz[rec] = valid_q[rec] && left_q[rec] && issued_q[rec] &&
        (!sent_q[rec] || (due_q[rec] != '0));
    assign rec_line[rec] = line_q[rec];
    assign mw_want[rec] = (mw_due_q[rec] != '0);

  end

  // ==========================================================================
  // Failed memory writes
  // ==========================================================================

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_mw_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (mw_want),
      .take (mw_take),
      .valid(mw_valid),
      .index(mw_pick)
  );

  assign mw_line = line_q[mw_pick];

  // ==========================================================================
  // B
  // ==========================================================================

  // A record answers once its write has left the table and both memory
  // writes have returned, or at once when locked or zeroizing
  logic      head_ready;
  logic      raise;
  logic      b_free;
  axi_resp_e resp;
  logic      decerr;
  err_code_e code;
  logic      node;

  assign head_ready = valid_q[send_q] && left_q[send_q] && !sent_q[send_q] &&
      ((due_q[send_q] == '0) || failmode);

  always_comb begin
    resp   = RESP_OKAY;
    decerr = 1'b0;
    code   = ERR_NONE;
    node   = 1'b0;
    if (zeroize) begin
      resp = RESP_SLVERR;
    end else if (check_q[send_q] == HCHK_STATE) begin
      resp = RESP_SLVERR;
      code = ERR_STATE;
    end else if (failmode) begin
      resp = RESP_SLVERR;
    end else if (check_q[send_q] == HCHK_DECERR) begin
      resp   = RESP_DECERR;
      decerr = 1'b1;
    end else if (check_q[send_q] == HCHK_BURST) begin
      resp = RESP_SLVERR;
      code = ERR_BURST;
    end else if (fail_q[send_q]) begin
      resp = RESP_SLVERR;
      code = code_q[send_q];
      node = node_q[send_q];
    end else if (berr_q[send_q]) begin
      resp = RESP_SLVERR;
    end
  end

  assign raise  = (code != ERR_NONE) || decerr;
  assign b_free = !b_valid || b_ready;
  assign send   = b_free && head_ready && !(raise && err_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (b_free) begin
      b_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) b <= '{id: id_q[send_q], resp: resp};
  end

  assign err_valid = send && raise;
  assign err_decerr = decerr;
  assign err_code = code;
  assign err_node = node;
  assign err_level = level_q[send_q];
  assign err_line = (code == ERR_STATE) ? '0 : line_q[send_q];

  // A record is reused once its B is sent and nothing is due to it
  assign retire = valid_q[retire_q] && sent_q[retire_q] &&
      (zeroize || ((due_q[retire_q] == '0) && (mw_due_q[retire_q] == '0)));

endmodule
