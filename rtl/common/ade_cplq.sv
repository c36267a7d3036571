// ============================================================================
// ade_cplq.sv : completion queue with several push ports
// ============================================================================

module ade_cplq #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 16,
    parameter int PUSHES  = 2,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [PUSHES-1:0]            push_valid,
    input logic [PUSHES-1:0][WIDTH-1:0] push_data,

    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int PUSH_W = $clog2(PUSHES + 1);

  // ==========================================================================
  // Pointers
  // ==========================================================================

  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_next;
  logic [COUNT_W-1:0] count_q;
  logic [ PUSH_W-1:0] push_count;

  // Free slots in order from the write pointer, and the ports that push
  // ahead of each port
  logic [  PTR_W-1:0] free_slot   [PUSHES+1];
  logic [ PUSH_W-1:0] pushes_below[PUSHES+1];

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign free_slot[0]    = wr_ptr_q;
  assign pushes_below[0] = '0;

  for (genvar port = 0; port < PUSHES; port++) begin : g_rank
    assign free_slot[port+1]    = ptr_next(free_slot[port]);
    assign pushes_below[port+1] = pushes_below[port] + PUSH_W'(push_valid[port]);
  end

  assign push_count = pushes_below[PUSHES];

  always_comb begin
    wr_ptr_next = wr_ptr_q;
    for (int taken = 1; taken <= PUSHES; taken++) begin
      if (push_count == PUSH_W'(taken)) wr_ptr_next = free_slot[taken];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) rd_ptr_q <= ptr_next(rd_ptr_q);
      if (push_count != '0) wr_ptr_q <= wr_ptr_next;
      if ((push_count != '0) || pop) begin
        count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop);
      end
    end
  end

  assign count = count_q;

  // ==========================================================================
  // Entries
  // ==========================================================================

  // Pushes in one cycle take the free slots in port order
  logic [PTR_W-1:0] push_slot[PUSHES];

  always_comb begin
    for (int port = 0; port < PUSHES; port++) begin
      push_slot[port] = free_slot[0];
      for (int taken = 1; taken < PUSHES; taken++) begin
        if (pushes_below[port] == PUSH_W'(taken)) push_slot[port] = free_slot[taken];
      end
    end
  end

  logic [WIDTH-1:0] entries[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [ WIDTH-1:0] entry_q;
    logic [PUSHES-1:0] write;
    logic [ WIDTH-1:0] write_data;

    always_comb begin
      write_data = push_data[0];
      for (int port = PUSHES - 1; port >= 0; port--) begin
        write[port] = push_valid[port] && (push_slot[port] == PTR_W'(i));
        if (write[port]) write_data = push_data[port];
      end
    end

    always_ff @(posedge clk) begin
      if (write != '0) entry_q <= write_data;
    end

    assign entries[i] = entry_q;
  end

  // ==========================================================================
  // Head
  // ==========================================================================

  assign head_valid = (count_q != '0);
  assign head       = entries[rd_ptr_q];

endmodule
