module fakeram7_256x32 #(
    parameter int BITS       = 32,
    parameter int WORD_DEPTH = 256,
    parameter int ADDR_WIDTH = 8
) (
    output logic [      BITS-1:0] rd_out,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic                  we_in,
    input  logic [      BITS-1:0] wd_in,
    input  logic                  clk,
    input  logic                  ce_in
);

  logic [BITS-1:0] memory[WORD_DEPTH];

  // The output is unknown after a cycle without ce_in, so it is made random in the first idle cycle and
  // held after that, because a fresh draw in every idle cycle slows the simulation.
  logic read_q;

  always_ff @(posedge clk) begin
    read_q <= ce_in;
  end

  // a read returns the word held before a write in the same cycle
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
      rd_out <= memory[addr_in];
    end else if (read_q) begin
      rd_out <= BITS'({8{$urandom()}});
    end
  end

endmodule
