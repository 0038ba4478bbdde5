module prs_post_cordic
  import prs_pkg::*;
#(
    parameter int PAD = 0
) (
    input  logic             core_clk,
    input  logic             core_rst_n,
    input  logic             post_cordic_valid,
    input  prs_cplx_t        post_cordic_beam,
    output logic             cordic_post_valid,
    output logic      [15:0] cordic_post_magnitude,
    output logic      [15:0] cordic_post_phase
);

  localparam int ITERATIONS = 16;
  localparam int XY_W = 20;
  localparam int STAGES = ITERATIONS + 1 + PAD;

  localparam logic [15:0] ATAN[ITERATIONS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd1,
      16'd0
  };

  logic        [STAGES-1:0] valid_q;
  logic signed [  XY_W-1:0] x_q     [ITERATIONS+1];
  logic signed [  XY_W-1:0] y_q     [ITERATIONS+1];
  logic        [      15:0] z_q     [ITERATIONS+1];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], post_cordic_valid};
    end
  end

  // coarse rotation into the right half plane
  logic signed [XY_W-1:0] x_init;
  logic signed [XY_W-1:0] y_init;

  assign x_init = XY_W'(post_cordic_beam.i) <<< 2;
  assign y_init = XY_W'(post_cordic_beam.q) <<< 2;

  always_ff @(posedge core_clk) begin
    if (post_cordic_valid) begin
      x_q[0] <= x_init[XY_W-1] ? -x_init : x_init;
      y_q[0] <= x_init[XY_W-1] ? -y_init : y_init;
      z_q[0] <= x_init[XY_W-1] ? 16'd32768 : 16'd0;
    end
  end

  // micro-rotations, one per stage
  for (genvar stage = 0; stage < ITERATIONS; stage++) begin : g_stage
    always_ff @(posedge core_clk) begin
      if (valid_q[stage]) begin
        if (!y_q[stage][XY_W-1]) begin
          x_q[stage+1] <= x_q[stage] + (y_q[stage] >>> stage);
          y_q[stage+1] <= y_q[stage] - (x_q[stage] >>> stage);
          z_q[stage+1] <= z_q[stage] + ATAN[stage];
        end else begin
          x_q[stage+1] <= x_q[stage] - (y_q[stage] >>> stage);
          y_q[stage+1] <= y_q[stage] + (x_q[stage] >>> stage);
          z_q[stage+1] <= z_q[stage] - ATAN[stage];
        end
      end
    end
  end

  // latency padding to line up with the offset dividers
  logic [PAD:0][31:0] result_q;

  assign result_q[0] = {z_q[ITERATIONS], 16'(x_q[ITERATIONS] >>> 3)};

  for (genvar pad = 0; pad < PAD; pad++) begin : g_pad
    always_ff @(posedge core_clk) begin
      if (valid_q[ITERATIONS+pad]) begin
        result_q[pad+1] <= result_q[pad];
      end
    end
  end

  assign cordic_post_valid     = valid_q[STAGES-1];
  assign cordic_post_magnitude = result_q[PAD][15:0];
  assign cordic_post_phase     = result_q[PAD][31:16];

endmodule
