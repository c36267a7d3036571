// ============================================================================
// ade_mec_req_issue.sv : issue order, same-line hazards and the lookup port
// ============================================================================

module ade_mec_req_issue
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic failmode,
    input logic zeroize,

    // Joins of served requests; a write of the same cycle joins first
    input logic              wjoin_valid,
    input logic [ TAG_W-1:0] wjoin_tag,
    input logic              wjoin_full,
    input logic              rjoin_valid,
    input logic [ TAG_W-1:0] rjoin_tag,
    // A served AR on offer, taken or not
    input logic              rjoin_offer,
    input logic [LINE_W-1:0] rjoin_line,

    // Table and completion queue view
    input logic [REQ_DEPTH-1:0] hz_active,
    input logic [REQ_DEPTH-1:0] ent_write,
    input logic [   LINE_W-1:0] ent_line  [REQ_DEPTH],
    input logic [REQ_DEPTH-1:0] wcq_hz,
    input logic [   LINE_W-1:0] wcq_line  [REQ_DEPTH],
    input logic [REQ_DEPTH-1:0] look2_want,

    // Lookups sent
    output logic             issue_valid,
    output logic [TAG_W-1:0] issue_tag,
    output logic             look2_valid,
    output logic [TAG_W-1:0] look2_tag,

    // Tree lookup port
    output logic         lookup_valid,
    input  logic         lookup_ready,
    output tree_lookup_t lookup
);

  localparam int QPTR_W = TAG_W;
  localparam int QCOUNT_W = TAG_W + 1;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             write;
    logic             full;
  } join_t;

  // ==========================================================================
  // Issue order queue
  // ==========================================================================

  // Requests behind the head. Two joins per cycle are taken, the write first.
  join_t                queue_q       [REQ_DEPTH];
  logic  [  QPTR_W-1:0] queue_rd_q;
  logic  [  QPTR_W-1:0] queue_wr_q;
  logic  [QCOUNT_W-1:0] queue_count_q;

  logic                 head_valid_q;
  logic  [   TAG_W-1:0] head_tag_q;
  logic  [  LINE_W-1:0] head_line_q;
  logic                 head_write_q;
  logic                 head_full_q;
  logic                 hz_valid_q;
  logic                 hz_q;

  logic                 issue;
  logic                 head_free;
  logic                 r_direct;
  logic                 queue_pop;
  logic  [         1:0] push_count;
  join_t                push_first;
  join_t                push_second;
  join_t                queue_head;

  // A read that joins while nothing waits goes straight to the head, and its
  // hazard is compared in the same cycle. A write always passes through the
  // queue, because its line is read from the table.
  assign head_free  = !head_valid_q && (queue_count_q == '0);
  assign r_direct   = rjoin_valid && head_free && !wjoin_valid;
  assign queue_head = queue_q[queue_rd_q];
  assign queue_pop  = !head_valid_q && (queue_count_q != '0);

  always_comb begin
    push_first  = '{tag: wjoin_tag, write: 1'b1, full: wjoin_full};
    push_second = '{tag: rjoin_tag, write: 1'b0, full: 1'b0};
    push_count  = 2'(wjoin_valid) + 2'(rjoin_valid && !r_direct);
    if (!wjoin_valid) push_first = push_second;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else if (failmode) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      queue_wr_q    <= queue_wr_q + QPTR_W'(push_count);
      queue_rd_q    <= queue_rd_q + QPTR_W'(queue_pop);
      queue_count_q <= queue_count_q + QCOUNT_W'(push_count) - QCOUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_count != 2'd0) queue_q[queue_wr_q] <= push_first;
    if (push_count == 2'd2) queue_q[queue_wr_q+QPTR_W'(1)] <= push_second;
  end

  // ==========================================================================
  // Head and hazard
  // ==========================================================================

  logic [LINE_W-1:0] cmp_line;
  logic              cmp_write;
  logic              hazard;

  // A head taken from the queue has its line read from the table first, and
  // its hazard compared in the next cycle
  // The line compared is chosen from the AR on offer, so the handshake is
  // not on this path. Its result is kept only when the AR is taken.
  logic              r_offer;

  assign r_offer   = rjoin_offer && head_free && !wjoin_valid;
  assign cmp_line  = r_offer ? rjoin_line : head_line_q;
  assign cmp_write = !r_offer && head_write_q;

  // Earlier requests of the line: issued entries, of which either one
  // writes, and writes in the completion queue
  always_comb begin
    hazard = 1'b0;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (hz_active[entry] && (ent_line[entry] == cmp_line) && (ent_write[entry] || cmp_write)) begin
        hazard = 1'b1;
      end
      if (wcq_hz[entry] && (wcq_line[entry] == cmp_line)) hazard = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      hz_valid_q   <= 1'b0;
      hz_q         <= 1'b0;
    end else if (failmode) begin
      head_valid_q <= 1'b0;
      hz_valid_q   <= 1'b0;
      hz_q         <= 1'b0;
    end else if (r_direct) begin
      head_valid_q <= 1'b1;
      hz_valid_q   <= 1'b1;
      hz_q         <= hazard;
    end else if (issue) begin
      head_valid_q <= 1'b0;
      hz_valid_q   <= 1'b0;
    end else if (queue_pop) begin
      head_valid_q <= 1'b1;
      hz_valid_q   <= 1'b0;
    end else if (head_valid_q) begin
      hz_valid_q <= 1'b1;
      hz_q       <= hazard;
    end
  end

  always_ff @(posedge clk) begin
    if (r_direct) begin
      head_tag_q   <= rjoin_tag;
      head_line_q  <= rjoin_line;
      head_write_q <= 1'b0;
      head_full_q  <= 1'b0;
    end else if (queue_pop) begin
      head_tag_q   <= queue_head.tag;
      head_line_q  <= ent_line[queue_head.tag];
      head_write_q <= queue_head.write;
      head_full_q  <= queue_head.full;
    end
  end

  // ==========================================================================
  // Lookup port
  // ==========================================================================

  logic             stage_free;
  logic             look2_any;
  logic [TAG_W-1:0] look2_pick;

  // Second lookups of partial writes go before new issues
  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_look2_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (look2_want),
      .take (look2_valid),
      .valid(look2_any),
      .index(look2_pick)
  );

  assign stage_free = !lookup_valid || lookup_ready;
  assign look2_valid = stage_free && look2_any && !failmode;
  assign look2_tag = look2_pick;
  assign issue = stage_free && !look2_any && head_valid_q && hz_valid_q && !hz_q && !failmode;
  assign issue_valid = issue;
  assign issue_tag = head_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else if (zeroize) begin
      lookup_valid <= 1'b0;
    end else if (stage_free) begin
      lookup_valid <= look2_valid || issue;
    end
  end

  always_ff @(posedge clk) begin
    if (look2_valid) begin
      lookup <= '{tag: look2_pick, line: ent_line[look2_pick], incr: 1'b1};
    end else if (issue) begin
      lookup <= '{tag: head_tag_q, line: head_line_q, incr: head_full_q};
    end
  end

endmodule
