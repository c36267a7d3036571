// ============================================================================
// ade_fifo.sv : synchronous FIFO with first-word fall-through
// ============================================================================

module ade_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [COUNT_W-1:0] count
);

  localparam int FLOP_BITS_MAX = 4096;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;
  logic [ ADDR_W-1:0] wr_ptr_q;
  logic [ ADDR_W-1:0] rd_ptr_q;
  logic               wr_ptr_en;
  logic               rd_ptr_en;

  if (DEPTH < 2) begin : g_bad_depth
    $error("ade_fifo needs DEPTH >= 2 for full throughput");
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  assign in_ready = (count_q != COUNT_W'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign count    = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (wr_ptr_en) begin
      wr_ptr_q <= (wr_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + ADDR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (rd_ptr_en) begin
      rd_ptr_q <= (rd_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + ADDR_W'(1);
    end
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    // ========================================================================
    // Flop storage
    // ========================================================================

    logic [WIDTH-1:0] mem_q    [    DEPTH];
    logic [WIDTH-1:0] read_view[2**ADDR_W];

    assign wr_ptr_en = push;
    assign rd_ptr_en = pop;
    assign out_valid = (count_q != '0);
    assign out_data  = read_view[rd_ptr_q];

    always_ff @(posedge clk) begin
      if (push) mem_q[wr_ptr_q] <= in_data;
    end

    // Spare indices of a depth that is not a power of two read zero, which
    // keeps x out of the read mux. The pointers wrap at DEPTH - 1 and never
    // reach them.
    for (genvar entry = 0; entry < 2 ** ADDR_W; entry++) begin : g_read_view
      if (entry < DEPTH) begin : g_entry
        assign read_view[entry] = mem_q[entry];
      end else begin : g_spare
        assign read_view[entry] = '0;
      end
    end

  end else begin : g_ram

    // ========================================================================
    // RAM storage with prefetch
    // ========================================================================

    // Two output registers sit behind the RAM. A read is issued only when the
    // registers can take its word a cycle later even if nothing pops, which
    // with the pop of this cycle keeps one word per cycle flowing. While the
    // RAM holds nothing, pushed words go straight to the registers.

    logic               bypass;
    logic               ram_read;
    logic [  WIDTH-1:0] ram_rd_data;
    logic [COUNT_W-1:0] ram_count_q;
    logic               read_pending_q;
    logic [        1:0] out_count_q;
    logic [        1:0] out_count_left;
    logic [  WIDTH-1:0] out_data_q     [2];
    logic               fill;
    logic [  WIDTH-1:0] fill_data;
    logic               head_en;
    logic [  WIDTH-1:0] head_data;
    logic               tail_en;

    assign out_valid = (out_count_q != 2'd0);
    assign out_data = out_data_q[0];
    assign out_count_left = out_count_q - 2'(pop);

    // Read issue
    assign bypass = push && (ram_count_q == '0) && !read_pending_q && (out_count_left != 2'd2);
    assign ram_read = (ram_count_q != '0) && ((out_count_left + 2'(read_pending_q)) <= 2'd1);
    assign wr_ptr_en = push && !bypass;
    assign rd_ptr_en = ram_read;

    ade_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_ptr_en),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .rd_en  (ram_read),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rd_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (wr_ptr_en != ram_read) begin
          ram_count_q <= wr_ptr_en ? ram_count_q + COUNT_W'(1) : ram_count_q - COUNT_W'(1);
        end
        read_pending_q <= ram_read;
      end
    end

    // Output registers
    assign fill      = read_pending_q || bypass;
    assign fill_data = read_pending_q ? ram_rd_data : in_data;
    assign head_en   = (pop && (out_count_q == 2'd2)) || (fill && (out_count_left == 2'd0));
    assign head_data = (pop && (out_count_q == 2'd2)) ? out_data_q[1] : fill_data;
    assign tail_en   = fill && (out_count_left == 2'd1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_count_q <= 2'd0;
      end else if (pop || fill) begin
        out_count_q <= out_count_left + 2'(fill);
      end
    end

    always_ff @(posedge clk) begin
      if (head_en) out_data_q[0] <= head_data;
      if (tail_en) out_data_q[1] <= fill_data;
    end

  end

endmodule
