/* verilator lint_off SYNCASYNCNET */
module prs_cfar_fifo_prop #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 232
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [      WIDTH-1:0] push_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic                   pop,
    input logic [$clog2(DEPTH):0] count,
    input logic                   ecc_uncorr
);

  localparam int MODEL_W = $clog2(DEPTH) + 2;

  logic [MODEL_W-1:0] pushed_q;
  logic [MODEL_W-1:0] popped_q;
  logic [MODEL_W-1:0] held;
  logic [  WIDTH-1:0] model_q  [2**MODEL_W];
  logic               poisoned_q;

  assign held = pushed_q - popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (pop) begin
        popped_q <= popped_q + 1'b1;
      end
    end
  end

  // an uncorrectable read aborts the frame, and the words behind it may differ from what was
  // pushed until the FIFO has drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= 1'b0;
    end else if (ecc_uncorr) begin
      poisoned_q <= 1'b1;
    end else if (held == '0) begin
      poisoned_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      model_q[pushed_q] <= push_data;
    end
  end

  // pushes stay below the full mark, so nothing is overwritten
  a_push_below_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> held < MODEL_W'(DEPTH));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) MODEL_W'(count) == held);

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> held != '0);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !poisoned_q && !ecc_uncorr |-> out_data == model_q[popped_q]);

endmodule
