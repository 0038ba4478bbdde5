// Stand-in for the synchronizer in the proofs, read by the Yosys Verilog frontend for $anyseq and
// $global_clock. A bit of d that changed in the last step before an edge can be taken at its old
// value, as a metastable first stage can resolve either way. It is then taken at the next edge.
module prs_sync #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] late;
  logic [WIDTH-1:0] d_step_q;
  logic [WIDTH-1:0] sample;
  logic [WIDTH-1:0] stage1_q;
  logic [WIDTH-1:0] stage2_q;

  assign late = $anyseq;

  always @($global_clock) begin
    d_step_q <= d;
  end

  assign sample = d ^ ((d ^ d_step_q) & late);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= RESET_VALUE;
      stage2_q <= RESET_VALUE;
    end else begin
      stage1_q <= sample;
      stage2_q <= stage1_q;
    end
  end

  assign q = stage2_q;

endmodule
