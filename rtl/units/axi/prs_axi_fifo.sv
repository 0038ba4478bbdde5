module prs_axi_fifo #(
    parameter  int DEPTH   = 2,
    parameter  int WIDTH   = 8,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // pointers wrap at the depth, which need not be a power of two
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[index] <= '0;
      end else if (push && write_ptr_q == PTR_W'(index)) begin
        entry_q[index] <= push_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= next_ptr(write_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= next_ptr(read_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  assign head  = entry_q[read_ptr_q];
  assign empty = (count_q == '0);
  assign full  = (count_q == COUNT_W'(DEPTH));
  assign count = count_q;

endmodule
