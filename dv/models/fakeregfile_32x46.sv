module fakeregfile_32x46 #(
    parameter int BITS       = 46,
    parameter int WORD_DEPTH = 32,
    parameter int ADDR_WIDTH = 5
) (
    output logic [      BITS-1:0] rdata_out,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    input  logic                  ren_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic                  wen_in,
    input  logic [      BITS-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  wclk
);

  logic [BITS-1:0] memory[WORD_DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // The output is unknown after a cycle without ren_in, so it is made random in the first idle cycle and
  // held after that, because a fresh draw in every idle cycle slows the simulation.
  logic read_q;

  always_ff @(posedge rclk) begin
    read_q <= ren_in;
  end

  // a read on a shared clock returns the word held before a write in the same cycle
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else if (read_q) begin
      rdata_out <= BITS'({8{$urandom()}});
    end
  end

endmodule
