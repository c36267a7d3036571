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

  // State of a record, cleared at allocation
  typedef struct packed {
    logic valid;
    logic left;
    logic issued;
    logic sent;
    logic fail;
    err_code_e code;
    logic node;
    logic [LEVEL_W-1:0] level;
    logic [1:0] due;
    logic berr;
    logic [1:0] mw_due;
  } rec_state_t;

  rec_state_t                  state_q  [REQ_DEPTH];
  logic        [     ID_W-1:0] id_q     [REQ_DEPTH];
  logic        [   LINE_W-1:0] line_q   [REQ_DEPTH];
  host_check_e                 check_q  [REQ_DEPTH];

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
    assign resp_hit  = bresp_valid && !zeroize && (bresp_rec == REC) && (state_q[rec].due != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[rec] <= '0;
      end else if (alloc_hit) begin
        state_q[rec]       <= '0;
        state_q[rec].valid <= 1'b1;
      end else begin
        if (retire && (retire_q == REC)) state_q[rec].valid <= 1'b0;
        if (send && (send_q == REC)) state_q[rec].sent <= 1'b1;
        if (leave_hit) begin
          state_q[rec].left   <= 1'b1;
          state_q[rec].issued <= leave_issued;
          state_q[rec].fail   <= leave_fail;
          state_q[rec].code   <= leave_code;
          state_q[rec].node   <= leave_node;
          state_q[rec].level  <= leave_level;
        end
        if (cmd_hit != resp_hit) begin
          state_q[rec].due <= cmd_hit ? state_q[rec].due + 2'd1 : state_q[rec].due - 2'd1;
        end
        if (resp_hit && bresp_error) state_q[rec].berr <= 1'b1;
        if ((resp_hit && bresp_error && !failmode) != (mw_take && (mw_pick == REC))) begin
          state_q[rec].mw_due <= (resp_hit && bresp_error && !failmode) ? state_q[rec].mw_due + 2'd1 :
              state_q[rec].mw_due - 2'd1;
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
    assign hz[rec] = state_q[rec].valid && state_q[rec].left && state_q[rec].issued &&
        (!state_q[rec].sent || (state_q[rec].due != '0));
    assign rec_line[rec] = line_q[rec];
    assign mw_want[rec] = (state_q[rec].mw_due != '0);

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
  err_code_e code;
  logic      node;

  assign head_ready = state_q[send_q].valid && state_q[send_q].left && !state_q[send_q].sent &&
      ((state_q[send_q].due == '0) || failmode);

  always_comb begin
    resp = RESP_OKAY;
    code = ERR_NONE;
    node = 1'b0;
    if (zeroize) begin
      resp = RESP_SLVERR;
    end else if (check_q[send_q] == HCHK_STATE) begin
      resp = RESP_SLVERR;
    end else if (failmode) begin
      resp = RESP_SLVERR;
    end else if (check_q[send_q] == HCHK_DECERR) begin
      resp = RESP_DECERR;
    end else if (check_q[send_q] == HCHK_BURST) begin
      resp = RESP_SLVERR;
    end else if (state_q[send_q].fail) begin
      resp = RESP_SLVERR;
      code = state_q[send_q].code;
      node = state_q[send_q].node;
    end else if (state_q[send_q].berr) begin
      resp = RESP_SLVERR;
    end
  end

  assign raise  = code != ERR_NONE;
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
  assign err_code = code;
  assign err_node = node;
  assign err_level = state_q[send_q].level;
  assign err_line = line_q[send_q];

  // A record is reused once its B is sent and nothing is due to it
  assign retire = state_q[retire_q].valid && state_q[retire_q].sent &&
      (zeroize || ((state_q[retire_q].due == '0) && (state_q[retire_q].mw_due == '0)));

endmodule
