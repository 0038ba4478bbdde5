// The table comes in by parameter because prs_twiddle_pkg is compiled after the primitives.
module prs_twiddle_rom #(
    parameter  int unsigned        OCTANT_SIZE                = 129,
    parameter  logic        [15:0] COS_MAGNITUDE[OCTANT_SIZE] = '{default: '0},
    parameter  logic        [15:0] SIN_MAGNITUDE[OCTANT_SIZE] = '{default: '0},
    localparam int unsigned        ADDRESS_W                  = $clog2(OCTANT_SIZE),
    localparam int unsigned        INDEX_W                    = ADDRESS_W + 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic        [INDEX_W-1:0] index,
    output logic signed [       15:0] cos_value,
    output logic signed [       15:0] sin_value
);

  // a positive 32768 saturates to 32767, a negated one stays exact
  function automatic logic signed [15:0] apply_sign(input logic [15:0] magnitude,
                                                    input logic negative);
    if (negative) begin
      return -magnitude;
    end else if (magnitude[15]) begin
      return 16'sh7fff;
    end else begin
      return magnitude;
    end
  endfunction

  // octant fold
  logic [          2:0] octant;
  logic [ADDRESS_W-2:0] offset;
  logic [ADDRESS_W-1:0] address;

  assign octant = index[INDEX_W-1-:3];
  assign offset = index[ADDRESS_W-2:0];

  // odd octants run back from the octant end
  assign address = octant[0] ? ADDRESS_W'(OCTANT_SIZE - 1) - ADDRESS_W'(offset) : ADDRESS_W'(offset);

  logic [ADDRESS_W-1:0] address_q;
  logic                 swap_q;
  logic                 cos_negative_q;
  logic                 sin_negative_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_q      <= '0;
      swap_q         <= 1'b0;
      cos_negative_q <= 1'b0;
      sin_negative_q <= 1'b0;
    end else if (enable) begin
      address_q      <= address;
      swap_q         <= octant[1] ^ octant[0];
      cos_negative_q <= octant[2] ^ octant[1];
      sin_negative_q <= octant[2];
    end
  end

  // table read
  logic [15:0] table_cos;
  logic [15:0] table_sin;

  assign table_cos = COS_MAGNITUDE[address_q];
  assign table_sin = SIN_MAGNITUDE[address_q];

  assign cos_value = apply_sign(swap_q ? table_sin : table_cos, cos_negative_q);
  assign sin_value = apply_sign(swap_q ? table_cos : table_sin, sin_negative_q);

endmodule
