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

  logic         [REQ_DEPTH-1:0] busy_q;
  logic         [REQ_DEPTH-1:0] write_q;
  logic         [REQ_DEPTH-1:0] refused_q;
  logic         [   LINE_W-1:0] line_q        [REQ_DEPTH];
  logic         [    TAG_W-1:0] rec_q         [REQ_DEPTH];
  logic         [REQ_DEPTH-1:0] joined_q;
  logic         [REQ_DEPTH-1:0] full_q;
  logic         [REQ_DEPTH-1:0] issued_q;
  logic         [REQ_DEPTH-1:0] phase2_q;
  logic         [    CTR_W-1:0] ctr_q         [REQ_DEPTH];
  logic         [REQ_DEPTH-1:0] zero_q;
  logic         [REQ_DEPTH-1:0] fail_q;
  err_code_e                    code_q        [REQ_DEPTH];
  logic         [REQ_DEPTH-1:0] node_q;
  logic         [  LEVEL_W-1:0] level_q       [REQ_DEPTH];
  logic         [REQ_DEPTH-1:0] tweak_asked_q;
  logic         [REQ_DEPTH-1:0] tweak_taken_q;
  logic         [REQ_DEPTH-1:0] tweak_done_q;
  logic         [REQ_DEPTH-1:0] look_due_q;
  logic         [REQ_DEPTH-1:0] need_rcmd_q;
  logic         [          2:0] data_due_q    [REQ_DEPTH];
  logic         [REQ_DEPTH-1:0] mac_due_q;
  logic         [          2:0] plain_due_q   [REQ_DEPTH];
  logic         [REQ_DEPTH-1:0] rtag_due_q;
  logic         [REQ_DEPTH-1:0] need_rpad_q;
  logic         [REQ_DEPTH-1:0] mem_err_q;
  logic         [REQ_DEPTH-1:0] verified_q;
  logic         [REQ_DEPTH-1:0] need_look2_q;
  logic         [REQ_DEPTH-1:0] need_data_q;
  logic         [REQ_DEPTH-1:0] need_wpad_q;
  logic         [REQ_DEPTH-1:0] wtag_due_q;
  logic         [REQ_DEPTH-1:0] need_mwr_q;
  logic         [REQ_DEPTH-1:0] mac_sent_q;
  logic         [REQ_DEPTH-1:0] released_q;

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
    assign res_hit = res_valid_q && (res_q.tag == TAG) && look_due_q[entry];
    assign read_phase = !write_q[entry] || (!full_q[entry] && !phase2_q[entry]);
    assign rbeat_hit = rbeat_valid && !zeroize && (rbeat_tag == TAG);

    // Both compare lanes never carry one entry in a cycle
    assign cmp_hit = (cmp_valid[0] && (cmp_tag[0] == TAG)) || (cmp_valid[1] && (cmp_tag[1] == TAG));
    assign cmp_pass = (cmp_valid[0] && (cmp_tag[0] == TAG)) ? cmp_equal[0] : cmp_equal[1];

    // Work that must end before the entry is reused
    assign tweak_due = tweak_asked_q[entry] && !tweak_done_q[entry];
    assign reads_due = (data_due_q[entry] != '0) || mac_due_q[entry] ||
        (plain_due_q[entry] != '0) || rtag_due_q[entry] || need_rpad_q[entry];
    assign writes_due = need_wpad_q[entry] || wtag_due_q[entry];
    assign quiet = !tweak_due && !reads_due && !writes_due && (!look_due_q[entry] || failmode);

    // Reads leave after their last beat, writes after their MAC command or
    // their failure. During a zeroize nothing is waited for.
    assign free_now[entry] = busy_q[entry] && !write_q[entry] && released_q[entry] &&
        (zeroize || quiet);
    assign leave_now[entry] = busy_q[entry] && write_q[entry] && joined_q[entry] &&
        (zeroize || (quiet && (refused_q[entry] || fail_q[entry] || failmode ||
                               mac_sent_q[entry])));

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
        joined_q[entry]      <= 1'b0;
        full_q[entry]        <= 1'b0;
        issued_q[entry]      <= 1'b0;
        phase2_q[entry]      <= 1'b0;
        zero_q[entry]        <= 1'b0;
        fail_q[entry]        <= 1'b0;
        code_q[entry]        <= ERR_NONE;
        node_q[entry]        <= 1'b0;
        level_q[entry]       <= '0;
        tweak_asked_q[entry] <= 1'b0;
        tweak_taken_q[entry] <= 1'b0;
        tweak_done_q[entry]  <= 1'b0;
        look_due_q[entry]    <= 1'b0;
        need_rcmd_q[entry]   <= 1'b0;
        data_due_q[entry]    <= '0;
        mac_due_q[entry]     <= 1'b0;
        plain_due_q[entry]   <= '0;
        rtag_due_q[entry]    <= 1'b0;
        need_rpad_q[entry]   <= 1'b0;
        mem_err_q[entry]     <= 1'b0;
        verified_q[entry]    <= 1'b0;
        need_look2_q[entry]  <= 1'b0;
        need_data_q[entry]   <= 1'b0;
        need_wpad_q[entry]   <= 1'b0;
        wtag_due_q[entry]    <= 1'b0;
        need_mwr_q[entry]    <= 1'b0;
        mac_sent_q[entry]    <= 1'b0;
        released_q[entry]    <= 1'b0;
      end else if (ar_hit || aw_hit) begin
        joined_q[entry]      <= ar_hit;
        full_q[entry]        <= 1'b0;
        issued_q[entry]      <= 1'b0;
        phase2_q[entry]      <= 1'b0;
        zero_q[entry]        <= 1'b0;
        fail_q[entry]        <= 1'b0;
        code_q[entry]        <= ERR_NONE;
        node_q[entry]        <= 1'b0;
        level_q[entry]       <= '0;
        tweak_asked_q[entry] <= !(aw_hit ? aw_refused : ar_refused) && !failmode;
        tweak_taken_q[entry] <= 1'b0;
        tweak_done_q[entry]  <= 1'b0;
        look_due_q[entry]    <= 1'b0;
        need_rcmd_q[entry]   <= 1'b0;
        data_due_q[entry]    <= '0;
        mac_due_q[entry]     <= 1'b0;
        plain_due_q[entry]   <= '0;
        rtag_due_q[entry]    <= 1'b0;
        need_rpad_q[entry]   <= 1'b0;
        mem_err_q[entry]     <= 1'b0;
        verified_q[entry]    <= 1'b0;
        need_look2_q[entry]  <= 1'b0;
        need_data_q[entry]   <= 1'b0;
        need_wpad_q[entry]   <= 1'b0;
        wtag_due_q[entry]    <= 1'b0;
        need_mwr_q[entry]    <= 1'b0;
        mac_sent_q[entry]    <= 1'b0;
        released_q[entry]    <= 1'b0;
      end else begin

        // W and issue
        if (wlast_valid && (wlast_tag == TAG)) begin
          joined_q[entry] <= 1'b1;
          full_q[entry]   <= wlast_full;
        end
        if (issue_valid && (issue_tag == TAG)) begin
          issued_q[entry]   <= 1'b1;
          look_due_q[entry] <= 1'b1;
        end
        if (look2_valid && (look2_tag == TAG)) begin
          phase2_q[entry]     <= 1'b1;
          look_due_q[entry]   <= 1'b1;
          need_look2_q[entry] <= 1'b0;
        end

        // Lookup result. A failed lookup of a partial write's first phase at
        // CTR_MAX is refused at once, so no memory access is made.
        if (res_hit) begin
          look_due_q[entry] <= 1'b0;
          if (!failmode) begin
            if (res_q.status != TREE_OK) begin
              fail_q[entry] <= 1'b1;
              code_q[entry]  <= (res_q.status == TREE_COUNTER) ? ERR_COUNTER :
                  (res_q.status == TREE_NODE_MAC) ? ERR_NODE_MAC : ERR_MEM_READ;
              node_q[entry] <= (res_q.status != TREE_COUNTER);
              level_q[entry] <= res_q.level;
            end else if (read_phase) begin
              ctr_q[entry] <= res_q.counter;
              if (write_q[entry] && res_max) begin
                fail_q[entry] <= 1'b1;
                code_q[entry] <= ERR_COUNTER;
              end else if (res_zero) begin
                zero_q[entry]       <= 1'b1;
                need_look2_q[entry] <= write_q[entry];
              end else begin
                need_rcmd_q[entry] <= 1'b1;
              end
            end else begin
              ctr_q[entry]       <= res_q.counter;
              need_data_q[entry] <= 1'b1;
            end
          end
        end

        // Tweak
        if ((rd_tweak_take && (rd_tweak_tag == TAG)) || (wr_tweak_take && (wr_tweak_tag == TAG))) begin
          tweak_taken_q[entry] <= 1'b1;
        end
        if (tweak_done_valid && !zeroize && (tweak_done_tag == TAG)) begin
          tweak_done_q[entry] <= tweak_asked_q[entry];
        end

        // Line and MAC reads
        if (rcmd_pick && (rcmd_pick_tag == TAG)) need_rcmd_q[entry] <= 1'b0;
        if (rcmd_data_take && (rcmd_take_tag == TAG)) begin
          data_due_q[entry]  <= 3'd4;
          plain_due_q[entry] <= 3'd4;
          rtag_due_q[entry]  <= 1'b1;
          need_rpad_q[entry] <= 1'b1;
        end else begin
          if (rbeat_hit && (rbeat_kind == MEM_DATA) && (data_due_q[entry] != '0)) begin
            data_due_q[entry] <= data_due_q[entry] - 3'd1;
          end
          if (plain_valid && !zeroize && (plain_tag == TAG) && (plain_due_q[entry] != '0)) begin
            plain_due_q[entry] <= plain_due_q[entry] - 3'd1;
          end
          if (rtag_valid && !zeroize && (rtag_tag == TAG)) rtag_due_q[entry] <= 1'b0;
          if (rpad_take && (rpad_tag == TAG)) need_rpad_q[entry] <= 1'b0;
        end
        if (rcmd_mac_take && (rcmd_take_tag == TAG)) begin
          mac_due_q[entry] <= 1'b1;
        end else if (rbeat_hit && (rbeat_kind == MEM_MAC)) begin
          mac_due_q[entry] <= 1'b0;
        end

        // A memory error outranks a MAC failure
        if (rbeat_hit && rbeat_error && !failmode &&
            (((rbeat_kind == MEM_DATA) && (data_due_q[entry] != '0)) ||
             ((rbeat_kind == MEM_MAC) && mac_due_q[entry]))) begin
          mem_err_q[entry] <= 1'b1;
          fail_q[entry]    <= 1'b1;
          code_q[entry]    <= ERR_MEM_READ;
          node_q[entry]    <= 1'b0;
        end

        if (cmp_hit && !zeroize && !fail_q[entry] && !mem_err_q[entry] && !failmode) begin
          if (cmp_pass) begin
            verified_q[entry]   <= 1'b1;
            need_look2_q[entry] <= write_q[entry];
          end else begin
            fail_q[entry] <= 1'b1;
            code_q[entry] <= ERR_DATA_MAC;
            node_q[entry] <= 1'b0;
          end
        end

        // Line write
        if (data_start && (data_tag == TAG)) begin
          need_data_q[entry] <= 1'b0;
          need_wpad_q[entry] <= 1'b1;
          wtag_due_q[entry]  <= 1'b1;
        end
        if (wpad_take && (wpad_tag == TAG)) need_wpad_q[entry] <= 1'b0;
        if (wtag_valid && !zeroize && (wtag_tag == TAG) && wtag_due_q[entry]) begin
          wtag_due_q[entry] <= 1'b0;
          need_mwr_q[entry] <= 1'b1;
        end
        if (mwr_pick && (mwr_pick_tag == TAG)) need_mwr_q[entry] <= 1'b0;
        if (mwr_take && (mwr_take_tag == TAG)) mac_sent_q[entry] <= 1'b1;

        // Release
        if (rel_done && (rel_done_tag == TAG)) released_q[entry] <= 1'b1;
      end
    end

    // Entry view
    assign rel_ready[entry] = refused_q[entry] || failmode || fail_q[entry] || zero_q[entry] ||
        (verified_q[entry] && (plain_due_q[entry] == '0));
    assign rel_fail[entry] = fail_q[entry];
    assign rel_zero[entry] = zero_q[entry];
    assign ent_code[entry] = code_q[entry];
    assign ent_node[entry] = node_q[entry];
    assign ent_level[entry] = level_q[entry];
    assign ent_line[entry] = line_q[entry];
    assign ent_ctr[entry] = ctr_q[entry];
    assign ent_rec[entry] = rec_q[entry];
    assign ent_verified[entry] = verified_q[entry];
    assign ent_plain_done[entry] = (plain_due_q[entry] == '0);

    // Wants of the job and command stages
    // A result that asks for the line read is offered to the read command
    // stage in its own cycle
    assign res_rcmd = res_hit && !failmode && (res_q.status == TREE_OK) && read_phase &&
        !res_zero && !(write_q[entry] && res_max);
    assign rcmd_want[entry] = busy_q[entry] && (need_rcmd_q[entry] || res_rcmd) &&
        tweak_taken_q[entry] && !failmode;
    assign rpad_want[entry] = busy_q[entry] && need_rpad_q[entry] && !zeroize;
    assign look2_want[entry] = busy_q[entry] && need_look2_q[entry] && !fail_q[entry] && !failmode;
    assign data_want[entry] = busy_q[entry] && need_data_q[entry] && tweak_done_q[entry] &&
        (plain_due_q[entry] == '0) && !failmode;
    assign wpad_want[entry] = busy_q[entry] && need_wpad_q[entry] && !zeroize;
    assign mwr_want[entry] = busy_q[entry] && need_mwr_q[entry] && !failmode;

  end

  assign busy       = busy_q;
  assign hz_active  = busy_q & issued_q & ~refused_q;
  assign ent_issued = issued_q;
  assign ent_write  = write_q;
  assign ent_full   = full_q;
  assign ent_zero   = zero_q;

  // ==========================================================================
  // Write hand-over
  // ==========================================================================

  logic leave_any;

  ade_mec_req_pick #(
      .N(REQ_DEPTH)
  ) u_leave_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .want (leave_now),
      .take (1'b1),
      .valid(leave_any),
      .index(leave_tag)
  );

  assign leave_valid = leave_any;

endmodule
