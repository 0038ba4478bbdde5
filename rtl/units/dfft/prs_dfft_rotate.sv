module prs_dfft_rotate #(
    parameter int WIDTH = 27,
    parameter int TAG_W = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    step,
    input  logic        [      1:0] op,
    input  logic signed [     15:0] in_cos,
    input  logic signed [     15:0] in_sin,
    input  logic signed [WIDTH-1:0] in_i,
    input  logic signed [WIDTH-1:0] in_q,
    input  logic        [TAG_W-1:0] in_tag,
    output logic signed [WIDTH-1:0] out_i,
    output logic signed [WIDTH-1:0] out_q,
    output logic        [TAG_W-1:0] out_tag
);

  localparam logic [1:0] OP_NONE = 2'd0;
  localparam logic [1:0] OP_NEG_J = 2'd1;
  localparam logic [1:0] OP_TWIDDLE = 2'd2;

  localparam int LO_W = 13;
  localparam int HI_W = WIDTH - LO_W;
  localparam int PROD_W = HI_W + 16;
  localparam int SUM_W = PROD_W + 1;
  localparam int ACC_W = SUM_W + 1;

  // operands
  logic signed [15:0] cos_0_q;
  logic signed [15:0] sin_0_q;
  logic signed [WIDTH-1:0] y_i_0_q;
  logic signed [WIDTH-1:0] y_q_0_q;
  logic [1:0] op_0_q;
  logic [TAG_W-1:0] tag_0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cos_0_q <= '0;
      sin_0_q <= '0;
      y_i_0_q <= '0;
      y_q_0_q <= '0;
      op_0_q  <= OP_NONE;
      tag_0_q <= '0;
    end else if (step) begin
      cos_0_q <= in_cos;
      sin_0_q <= in_sin;
      y_i_0_q <= in_i;
      y_q_0_q <= in_q;
      op_0_q  <= op;
      tag_0_q <= in_tag;
    end
  end

  // partial products, each operand split into a signed high and an unsigned low part
  logic signed [HI_W-1:0] y_i_hi;
  logic signed [HI_W-1:0] y_q_hi;
  logic signed [  LO_W:0] y_i_lo;
  logic signed [  LO_W:0] y_q_lo;

  assign y_i_hi = HI_W'(y_i_0_q >>> LO_W);
  assign y_q_hi = HI_W'(y_q_0_q >>> LO_W);
  assign y_i_lo = {1'b0, y_i_0_q[LO_W-1:0]};
  assign y_q_lo = {1'b0, y_q_0_q[LO_W-1:0]};

  logic signed [PROD_W-1:0] ihc_1_q;
  logic signed [PROD_W-1:0] qhs_1_q;
  logic signed [PROD_W-1:0] qhc_1_q;
  logic signed [PROD_W-1:0] ihs_1_q;
  logic signed [PROD_W-1:0] ilc_1_q;
  logic signed [PROD_W-1:0] qls_1_q;
  logic signed [PROD_W-1:0] qlc_1_q;
  logic signed [PROD_W-1:0] ils_1_q;
  logic signed [WIDTH-1:0] y_i_1_q;
  logic signed [WIDTH-1:0] y_q_1_q;
  logic [1:0] op_1_q;
  logic [TAG_W-1:0] tag_1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ihc_1_q <= '0;
      qhs_1_q <= '0;
      qhc_1_q <= '0;
      ihs_1_q <= '0;
      ilc_1_q <= '0;
      qls_1_q <= '0;
      qlc_1_q <= '0;
      ils_1_q <= '0;
      y_i_1_q <= '0;
      y_q_1_q <= '0;
      op_1_q  <= OP_NONE;
      tag_1_q <= '0;
    end else if (step) begin
      ihc_1_q <= PROD_W'(y_i_hi * cos_0_q);
      qhs_1_q <= PROD_W'(y_q_hi * sin_0_q);
      qhc_1_q <= PROD_W'(y_q_hi * cos_0_q);
      ihs_1_q <= PROD_W'(y_i_hi * sin_0_q);
      ilc_1_q <= PROD_W'(y_i_lo * cos_0_q);
      qls_1_q <= PROD_W'(y_q_lo * sin_0_q);
      qlc_1_q <= PROD_W'(y_q_lo * cos_0_q);
      ils_1_q <= PROD_W'(y_i_lo * sin_0_q);
      y_i_1_q <= y_i_0_q;
      y_q_1_q <= y_q_0_q;
      op_1_q  <= op_0_q;
      tag_1_q <= tag_0_q;
    end
  end

  // high and low sums
  logic signed [SUM_W-1:0] hi_i_2_q;
  logic signed [SUM_W-1:0] hi_q_2_q;
  logic signed [SUM_W-1:0] lo_i_2_q;
  logic signed [SUM_W-1:0] lo_q_2_q;
  logic signed [WIDTH-1:0] y_i_2_q;
  logic signed [WIDTH-1:0] y_q_2_q;
  logic [1:0] op_2_q;
  logic [TAG_W-1:0] tag_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_i_2_q <= '0;
      hi_q_2_q <= '0;
      lo_i_2_q <= '0;
      lo_q_2_q <= '0;
      y_i_2_q  <= '0;
      y_q_2_q  <= '0;
      op_2_q   <= OP_NONE;
      tag_2_q  <= '0;
    end else if (step) begin
      hi_i_2_q <= SUM_W'(ihc_1_q) + SUM_W'(qhs_1_q);
      hi_q_2_q <= SUM_W'(qhc_1_q) - SUM_W'(ihs_1_q);
      lo_i_2_q <= SUM_W'(ilc_1_q) + SUM_W'(qls_1_q);
      lo_q_2_q <= SUM_W'(qlc_1_q) - SUM_W'(ils_1_q);
      y_i_2_q  <= y_i_1_q;
      y_q_2_q  <= y_q_1_q;
      op_2_q   <= op_1_q;
      tag_2_q  <= tag_1_q;
    end
  end

  // rounding constant goes into the low part
  logic signed [SUM_W-1:0] hi_i_3_q;
  logic signed [SUM_W-1:0] hi_q_3_q;
  logic signed [SUM_W-1:0] lo_i_3_q;
  logic signed [SUM_W-1:0] lo_q_3_q;
  logic signed [WIDTH-1:0] y_i_3_q;
  logic signed [WIDTH-1:0] y_q_3_q;
  logic [1:0] op_3_q;
  logic [TAG_W-1:0] tag_3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_i_3_q <= '0;
      hi_q_3_q <= '0;
      lo_i_3_q <= '0;
      lo_q_3_q <= '0;
      y_i_3_q  <= '0;
      y_q_3_q  <= '0;
      op_3_q   <= OP_NONE;
      tag_3_q  <= '0;
    end else if (step) begin
      hi_i_3_q <= hi_i_2_q;
      hi_q_3_q <= hi_q_2_q;
      lo_i_3_q <= lo_i_2_q + SUM_W'(1 << 14);
      lo_q_3_q <= lo_q_2_q + SUM_W'(1 << 14);
      y_i_3_q  <= y_i_2_q;
      y_q_3_q  <= y_q_2_q;
      op_3_q   <= op_2_q;
      tag_3_q  <= tag_2_q;
    end
  end

  // (hi * 2^13 + lo) >> 15 equals (hi + (lo >> 13)) >> 2
  logic signed [ACC_W-1:0] acc_i;
  logic signed [ACC_W-1:0] acc_q;
  logic signed [WIDTH-1:0] rot_i;
  logic signed [WIDTH-1:0] rot_q;

  assign acc_i = ACC_W'(hi_i_3_q) + ACC_W'(lo_i_3_q >>> LO_W);
  assign acc_q = ACC_W'(hi_q_3_q) + ACC_W'(lo_q_3_q >>> LO_W);

  always_comb begin
    unique case (op_3_q)
      OP_TWIDDLE: begin
        rot_i = WIDTH'(acc_i >>> 2);
        rot_q = WIDTH'(acc_q >>> 2);
      end
      OP_NEG_J: begin
        rot_i = y_q_3_q;
        rot_q = -y_i_3_q;
      end
      default: begin
        rot_i = y_i_3_q;
        rot_q = y_q_3_q;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_i   <= '0;
      out_q   <= '0;
      out_tag <= '0;
    end else if (step) begin
      out_i   <= rot_i;
      out_q   <= rot_q;
      out_tag <= tag_3_q;
    end
  end

endmodule
