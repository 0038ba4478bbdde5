module prs_ram_core_flop #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 39,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // storage holds data only, so it has no reset
  always_ff @(posedge clk) begin
    if (req && we) begin
      memory[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= memory[addr];
    end
  end

endmodule
