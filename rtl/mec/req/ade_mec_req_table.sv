// ============================================================================
// ade_mec_req_table.sv : request table, entry state and request progress
// ============================================================================

module ade_mec_req_table
  import ade_mec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Locked or not serving, and zeroize
    input logic failmode,
    input logic zeroize,

    // Allocation
    input  logic              ar_valid,
    input  logic              aw_valid,
    input  logic              rec_room,
    output logic              ar_room,
    output logic              aw_room,
    output logic [ TAG_W-1:0] ar_tag,
    output logic [ TAG_W-1:0] aw_tag,
    input  logic              ar_take,
    input  logic [LINE_W-1:0] ar_line,
    input  logic              ar_refused,
    input  logic              aw_take,
    input  logic [LINE_W-1:0] aw_line,
    input  logic              aw_refused,
    input  logic [ TAG_W-1:0] aw_rec,

    // Last W beat
    input logic             wlast_valid,
    input logic [TAG_W-1:0] wlast_tag,
    input logic             wlast_full,

    // Lookups and results
    input  logic                         issue_valid,
    input  logic         [    TAG_W-1:0] issue_tag,
    output logic         [REQ_DEPTH-1:0] look2_want,
    input  logic                         look2_valid,
    input  logic         [    TAG_W-1:0] look2_tag,
    input  logic                         result_valid,
    input  tree_result_t                 result,

    // Tweaks
    input logic             rd_tweak_take,
    input logic [TAG_W-1:0] rd_tweak_tag,
    input logic             wr_tweak_take,
    input logic [TAG_W-1:0] wr_tweak_tag,
    input logic             tweak_done_valid,
    input logic [TAG_W-1:0] tweak_done_tag,

    // Line reads
    output logic      [REQ_DEPTH-1:0]            rcmd_want,
    input  logic                                 rcmd_pick,
    input  logic      [    TAG_W-1:0]            rcmd_pick_tag,
    input  logic                                 rcmd_data_take,
    input  logic                                 rcmd_mac_take,
    input  logic      [    TAG_W-1:0]            rcmd_take_tag,
    output logic      [REQ_DEPTH-1:0]            rpad_want,
    input  logic                                 rpad_take,
    input  logic      [    TAG_W-1:0]            rpad_tag,
    input  logic                                 rbeat_valid,
    input  logic      [    TAG_W-1:0]            rbeat_tag,
    input  mem_kind_e                            rbeat_kind,
    input  logic                                 rbeat_error,
    input  logic                                 plain_valid,
    input  logic      [    TAG_W-1:0]            plain_tag,
    input  logic                                 rtag_valid,
    input  logic      [    TAG_W-1:0]            rtag_tag,
    input  logic      [          1:0]            cmp_valid,
    input  logic      [          1:0][TAG_W-1:0] cmp_tag,
    input  logic      [          1:0]            cmp_equal,

    // Line writes
    output logic [REQ_DEPTH-1:0] data_want,
    input  logic                 data_start,
    input  logic [    TAG_W-1:0] data_tag,
    output logic [REQ_DEPTH-1:0] wpad_want,
    input  logic                 wpad_take,
    input  logic [    TAG_W-1:0] wpad_tag,
    input  logic                 wtag_valid,
    input  logic [    TAG_W-1:0] wtag_tag,
    output logic [REQ_DEPTH-1:0] mwr_want,
    input  logic                 mwr_pick,
    input  logic [    TAG_W-1:0] mwr_pick_tag,
    input  logic                 mwr_take,
    input  logic [    TAG_W-1:0] mwr_take_tag,

    // Release of reads
    output logic      [REQ_DEPTH-1:0] rel_ready,
    output logic      [REQ_DEPTH-1:0] rel_fail,
    output logic      [REQ_DEPTH-1:0] rel_zero,
    output err_code_e                 ent_code    [REQ_DEPTH],
    output logic      [REQ_DEPTH-1:0] ent_node,
    output logic      [  LEVEL_W-1:0] ent_level   [REQ_DEPTH],
    input  logic                      rel_done,
    input  logic      [    TAG_W-1:0] rel_done_tag,

    // Write hand-over to the completion queue
    output logic             leave_valid,
    output logic [TAG_W-1:0] leave_tag,

    // Entry view
    output logic [            REQ_DEPTH-1:0] busy,
    output logic [            REQ_DEPTH-1:0] hz_active,
    output logic [            REQ_DEPTH-1:0] ent_issued,
    output logic [            REQ_DEPTH-1:0] ent_write,
    output logic [            REQ_DEPTH-1:0] ent_full,
    output logic [            REQ_DEPTH-1:0] ent_zero,
    output logic [               LINE_W-1:0] ent_line      [REQ_DEPTH],
    output logic [                CTR_W-1:0] ent_ctr       [REQ_DEPTH],
    output logic [                TAG_W-1:0] ent_rec       [REQ_DEPTH],
    output logic [            REQ_DEPTH-1:0] ent_verified,
    output logic [            REQ_DEPTH-1:0] ent_plain_done,
    output logic [$clog2(REQ_DEPTH/2+1)-1:0] write_count
);

  localparam int HALF = REQ_DEPTH / 2;
  localparam int WCOUNT_W = $clog2(HALF + 1);

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // Progress of the request in an entry, cleared at allocation
  typedef struct packed {
    logic joined;
    logic full;
    logic issued;
    logic phase2;
    logic zero;
    logic fail;
    err_code_e code;
    logic node;
    logic [LEVEL_W-1:0] level;
    logic tweak_asked;
    logic tweak_taken;
    logic tweak_done;
    logic look_due;
    logic need_rcmd;
    logic [2:0] data_due;
    logic mac_due;
    logic [2:0] plain_due;
    logic rtag_due;
    logic need_rpad;
    logic mem_err;
    logic verified;
    logic need_look2;
    logic need_data;
    logic need_wpad;
    logic wtag_due;
    logic need_mwr;
    logic mac_sent;
    logic released;
  } progress_t;

  logic         [REQ_DEPTH-1:0] busy_q;
  logic         [REQ_DEPTH-1:0] write_q;
  logic         [REQ_DEPTH-1:0] refused_q;
  logic         [   LINE_W-1:0] line_q      [REQ_DEPTH];
  logic         [    TAG_W-1:0] rec_q       [REQ_DEPTH];
  logic         [    CTR_W-1:0] ctr_q       [REQ_DEPTH];
  progress_t                    prog_q      [REQ_DEPTH];

  // ==========================================================================
  // Lookup result
  // ==========================================================================

  // The result is registered, and its zero and limit checks are made on the
  // register.
  logic                         res_valid_q;
  tree_result_t                 res_q;
  logic                         res_zero;
  logic                         res_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= result_valid && !zeroize;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) res_q <= result;
  end

  assign res_zero = (res_q.counter == '0);
  assign res_max  = (res_q.counter == CTR_MAX);

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic [REQ_DEPTH-1:0] free_mask;
  logic                 free_any;
  logic [    TAG_W-1:0] free_low;
  logic [    TAG_W-1:0] free_high;
  logic [ WCOUNT_W-1:0] write_count_q;
  logic [REQ_DEPTH-1:0] free_now;
  logic [REQ_DEPTH-1:0] leave_now;

  assign free_mask = ~busy_q;
  assign free_any  = |free_mask;

  // Reads take the lowest free entry and writes the highest, so an AR and an
  // AW of one cycle never meet while two entries are free
  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int entry = REQ_DEPTH - 1; entry >= 0; entry--) begin
      if (free_mask[entry]) free_low = TAG_W'(entry);
    end
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (free_mask[entry]) free_high = TAG_W'(entry);
    end
  end

  // Two free entries serve an AR and an AW at once. A last free entry wanted
  // by both goes to them by turns, so neither stream starves the other.
  logic two_free;
  logic aw_allowed;
  logic contest;
  logic write_turn_q;

  assign two_free   = free_any && (free_low != free_high);
  assign aw_allowed = (write_count_q != WCOUNT_W'(HALF)) && rec_room;
  assign contest    = free_any && !two_free && ar_valid && aw_valid && aw_allowed;
  assign ar_room    = two_free || (free_any && !(contest && write_turn_q));
  assign aw_room    = aw_allowed && (two_free || (free_any && !(contest && !write_turn_q)));
  assign ar_tag     = free_low;
  assign aw_tag     = free_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_turn_q <= 1'b0;
    end else if (contest) begin
      write_turn_q <= !write_turn_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (aw_take != leave_valid) begin
      write_count_q <= aw_take ? write_count_q + WCOUNT_W'(1) : write_count_q - WCOUNT_W'(1);
    end
  end

  assign write_count = write_count_q;

  // ==========================================================================
  // Entries
  // ==========================================================================

  for (genvar entry = 0; entry < REQ_DEPTH; entry++) begin : g_entry

    localparam logic [TAG_W-1:0] TAG = TAG_W'(entry);

    logic ar_hit;
    logic aw_hit;
    logic res_hit;
    logic read_phase;
    logic res_rcmd;
    logic rbeat_hit;
    logic cmp_hit;
    logic cmp_pass;
    logic tweak_due;
    logic reads_due;
    logic writes_due;
    logic quiet;

    assign ar_hit = ar_take && (ar_tag == TAG);
    assign aw_hit = aw_take && (aw_tag == TAG);
    assign res_hit = res_valid_q && (res_q.tag == TAG) && prog_q[entry].look_due;
    assign read_phase = !write_q[entry] || (!prog_q[entry].full && !prog_q[entry].phase2);
    assign rbeat_hit = rbeat_valid && !zeroize && (rbeat_tag == TAG);

    // Both compare lanes never carry one entry in a cycle
    assign cmp_hit = (cmp_valid[0] && (cmp_tag[0] == TAG)) || (cmp_valid[1] && (cmp_tag[1] == TAG));
    assign cmp_pass = (cmp_valid[0] && (cmp_tag[0] == TAG)) ? cmp_equal[0] : cmp_equal[1];

    // Work that must end before the entry is reused
    assign tweak_due = prog_q[entry].tweak_asked && !prog_q[entry].tweak_done;
    assign reads_due = (prog_q[entry].data_due != '0) || prog_q[entry].mac_due ||
        (prog_q[entry].plain_due != '0) || prog_q[entry].rtag_due || prog_q[entry].need_rpad;
    assign writes_due = prog_q[entry].need_wpad || prog_q[entry].wtag_due;
    assign quiet = !tweak_due && !reads_due && !writes_due && (!prog_q[entry].look_due || failmode);

    // Reads leave after their last beat, writes after their MAC command or
    // their failure. During a zeroize nothing is waited for.
    assign free_now[entry] = busy_q[entry] && !write_q[entry] && prog_q[entry].released &&
        (zeroize || quiet);
    assign leave_now[entry] = busy_q[entry] && write_q[entry] && prog_q[entry].joined &&
        (zeroize || (quiet && (refused_q[entry] || prog_q[entry].fail || failmode ||
                               prog_q[entry].mac_sent)));

    // Allocation and the static fields
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[entry]    <= 1'b0;
        write_q[entry]   <= 1'b0;
        refused_q[entry] <= 1'b0;
      end else if (ar_hit || aw_hit) begin
        busy_q[entry]    <= 1'b1;
        write_q[entry]   <= aw_hit;
        refused_q[entry] <= aw_hit ? aw_refused : ar_refused;
      end else if (free_now[entry] || (leave_valid && (leave_tag == TAG))) begin
        busy_q[entry] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ar_hit) line_q[entry] <= ar_line;
      else if (aw_hit) line_q[entry] <= aw_line;
      if (aw_hit) rec_q[entry] <= aw_rec;
    end

    // Progress of the request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prog_q[entry] <= '0;
      end else if (ar_hit || aw_hit) begin
        prog_q[entry]             <= '0;
        prog_q[entry].joined      <= ar_hit;
        prog_q[entry].tweak_asked <= !(aw_hit ? aw_refused : ar_refused) && !failmode;
      end else begin

        // W and issue
        if (wlast_valid && (wlast_tag == TAG)) begin
          prog_q[entry].joined <= 1'b1;
          prog_q[entry].full   <= wlast_full;
        end
        if (issue_valid && (issue_tag == TAG)) begin
          prog_q[entry].issued   <= 1'b1;
          prog_q[entry].look_due <= 1'b1;
        end
        if (look2_valid && (look2_tag == TAG)) begin
          prog_q[entry].phase2     <= 1'b1;
          prog_q[entry].look_due   <= 1'b1;
          prog_q[entry].need_look2 <= 1'b0;
        end

        // Lookup result. A failed lookup of a partial write's first phase at
        // CTR_MAX is refused at once, so no memory access is made.
        if (res_hit) begin
          prog_q[entry].look_due <= 1'b0;
          if (!failmode) begin
            if (res_q.status != TREE_OK) begin
              prog_q[entry].fail <= 1'b1;
              prog_q[entry].code  <= (res_q.status == TREE_COUNTER) ? ERR_COUNTER :
                  (res_q.status == TREE_NODE_MAC) ? ERR_NODE_MAC : ERR_MEM_READ;
              prog_q[entry].node <= (res_q.status != TREE_COUNTER);
              prog_q[entry].level <= res_q.level;
            end else if (read_phase) begin
              ctr_q[entry] <= res_q.counter;
              if (write_q[entry] && res_max) begin
                prog_q[entry].fail <= 1'b1;
                prog_q[entry].code <= ERR_COUNTER;
              end else if (res_zero) begin
                prog_q[entry].zero       <= 1'b1;
                prog_q[entry].need_look2 <= write_q[entry];
              end else begin
                prog_q[entry].need_rcmd <= 1'b1;
              end
            end else begin
              ctr_q[entry]            <= res_q.counter;
              prog_q[entry].need_data <= 1'b1;
            end
          end
        end

        // Tweak
        if ((rd_tweak_take && (rd_tweak_tag == TAG)) || (wr_tweak_take && (wr_tweak_tag == TAG))) begin
          prog_q[entry].tweak_taken <= 1'b1;
        end
        if (tweak_done_valid && !zeroize && (tweak_done_tag == TAG)) begin
          prog_q[entry].tweak_done <= prog_q[entry].tweak_asked;
        end

        // Line and MAC reads
        if (rcmd_pick && (rcmd_pick_tag == TAG)) prog_q[entry].need_rcmd <= 1'b0;
        if (rcmd_data_take && (rcmd_take_tag == TAG)) begin
          prog_q[entry].data_due  <= 3'd4;
          prog_q[entry].plain_due <= 3'd4;
          prog_q[entry].rtag_due  <= 1'b1;
          prog_q[entry].need_rpad <= 1'b1;
        end else begin
          if (rbeat_hit && (rbeat_kind == MEM_DATA) && (prog_q[entry].data_due != '0)) begin
            prog_q[entry].data_due <= prog_q[entry].data_due - 3'd1;
          end
          if (plain_valid && !zeroize && (plain_tag == TAG) && (prog_q[entry].plain_due != '0)) begin
            prog_q[entry].plain_due <= prog_q[entry].plain_due - 3'd1;
          end
          if (rtag_valid && !zeroize && (rtag_tag == TAG)) prog_q[entry].rtag_due <= 1'b0;
          if (rpad_take && (rpad_tag == TAG)) prog_q[entry].need_rpad <= 1'b0;
        end
        if (rcmd_mac_take && (rcmd_take_tag == TAG)) begin
          prog_q[entry].mac_due <= 1'b1;
        end else if (rbeat_hit && (rbeat_kind == MEM_MAC)) begin
          prog_q[entry].mac_due <= 1'b0;
        end

        // A memory error outranks a MAC failure
        if (rbeat_hit && rbeat_error && !failmode &&
            (((rbeat_kind == MEM_DATA) && (prog_q[entry].data_due != '0)) ||
             ((rbeat_kind == MEM_MAC) && prog_q[entry].mac_due))) begin
          prog_q[entry].mem_err <= 1'b1;
          prog_q[entry].fail    <= 1'b1;
          prog_q[entry].code    <= ERR_MEM_READ;
          prog_q[entry].node    <= 1'b0;
        end

        if (cmp_hit && !zeroize && !prog_q[entry].fail && !prog_q[entry].mem_err && !failmode) begin
          if (cmp_pass) begin
            prog_q[entry].verified   <= 1'b1;
            prog_q[entry].need_look2 <= write_q[entry];
          end else begin
            prog_q[entry].fail <= 1'b1;
            prog_q[entry].code <= ERR_DATA_MAC;
            prog_q[entry].node <= 1'b0;
          end
        end

        // Line write
        if (data_start && (data_tag == TAG)) begin
          prog_q[entry].need_data <= 1'b0;
          prog_q[entry].need_wpad <= 1'b1;
          prog_q[entry].wtag_due  <= 1'b1;
        end
        if (wpad_take && (wpad_tag == TAG)) prog_q[entry].need_wpad <= 1'b0;
        if (wtag_valid && !zeroize && (wtag_tag == TAG) && prog_q[entry].wtag_due) begin
          prog_q[entry].wtag_due <= 1'b0;
          prog_q[entry].need_mwr <= 1'b1;
        end
        if (mwr_pick && (mwr_pick_tag == TAG)) prog_q[entry].need_mwr <= 1'b0;
        if (mwr_take && (mwr_take_tag == TAG)) prog_q[entry].mac_sent <= 1'b1;

        // Release
        if (rel_done && (rel_done_tag == TAG)) prog_q[entry].released <= 1'b1;
      end
    end

    // Entry view
    assign rel_ready[entry] = refused_q[entry] || failmode || prog_q[entry].fail || prog_q[entry].zero ||
        (prog_q[entry].verified && (prog_q[entry].plain_due == '0));
    assign rel_fail[entry] = prog_q[entry].fail;
    assign rel_zero[entry] = prog_q[entry].zero;
    assign ent_code[entry] = prog_q[entry].code;
    assign ent_node[entry] = prog_q[entry].node;
    assign ent_level[entry] = prog_q[entry].level;
    assign ent_line[entry] = line_q[entry];
    assign ent_ctr[entry] = ctr_q[entry];
    assign ent_rec[entry] = rec_q[entry];
    assign ent_verified[entry] = prog_q[entry].verified;
    assign ent_plain_done[entry] = (prog_q[entry].plain_due == '0);
    assign ent_issued[entry] = prog_q[entry].issued;
    assign ent_full[entry] = prog_q[entry].full;
    assign ent_zero[entry] = prog_q[entry].zero;
    assign hz_active[entry] = busy_q[entry] && prog_q[entry].issued && !refused_q[entry];

    // Wants of the job and command stages
    // A result that asks for the line read is offered to the read command
    // stage in its own cycle
    assign res_rcmd = res_hit && !failmode && (res_q.status == TREE_OK) && read_phase &&
        !res_zero && !(write_q[entry] && res_max);
    assign rcmd_want[entry] = busy_q[entry] && (prog_q[entry].need_rcmd || res_rcmd) &&
        prog_q[entry].tweak_taken && !failmode;
    assign rpad_want[entry] = busy_q[entry] && prog_q[entry].need_rpad && !zeroize;
    assign look2_want[entry] = busy_q[entry] && prog_q[entry].need_look2 && !prog_q[entry].fail && !failmode;
    assign data_want[entry] = busy_q[entry] && prog_q[entry].need_data && prog_q[entry].tweak_done &&
        (prog_q[entry].plain_due == '0) && !failmode;
    assign wpad_want[entry] = busy_q[entry] && prog_q[entry].need_wpad && !zeroize;
    assign mwr_want[entry] = busy_q[entry] && prog_q[entry].need_mwr && !failmode;

  end

  assign busy      = busy_q;
  assign ent_write = write_q;


  // ==========================================================================
  // Write hand-over
  // ==========================================================================

  // The candidates are registered, and a write handed over in the cycle
  // before is masked by its busy bit, which has dropped by then. An entry
  // taken again at once is no candidate, because its candidate bit was
  // computed while it was free.
  logic [REQ_DEPTH-1:0] leave_cand_q;
  logic                 leave_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_cand_q <= '0;
    end else begin
      leave_cand_q <= leave_now;
    end
  end

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_leave_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (leave_cand_q & busy_q),
      .take (1'b1),
      .valid(leave_any),
      .index(leave_tag)
  );

  assign leave_valid = leave_any;

endmodule
