module prs_ram_core_flop_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 39,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // storage holds data only, so it has no reset
  always_ff @(posedge clk) begin
    if (we) begin
      memory[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= memory[raddr];
    end
  end

endmodule
