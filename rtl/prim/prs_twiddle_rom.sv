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

  typedef logic [15:0] table_t[OCTANT_SIZE];

  // a positive 32768 saturates to 32767, a negated one stays exact
  function automatic table_t positive_table(input table_t magnitude);
    table_t result;
    for (int k = 0; k < int'(OCTANT_SIZE); k++) begin
      result[k] = magnitude[k][15] ? 16'h7fff : magnitude[k];
    end
    return result;
  endfunction

  function automatic table_t negative_table(input table_t magnitude);
    table_t result;
    for (int k = 0; k < int'(OCTANT_SIZE); k++) begin
      result[k] = -magnitude[k];
    end
    return result;
  endfunction

  // signed tables, so that no negation follows the read
  localparam table_t POSITIVE_COS = positive_table(COS_MAGNITUDE);
  localparam table_t NEGATIVE_COS = negative_table(COS_MAGNITUDE);
  localparam table_t POSITIVE_SIN = positive_table(SIN_MAGNITUDE);
  localparam table_t NEGATIVE_SIN = negative_table(SIN_MAGNITUDE);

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
  always_comb begin
    unique case ({
      swap_q, cos_negative_q
    })
      2'b00:   cos_value = POSITIVE_COS[address_q];
      2'b01:   cos_value = NEGATIVE_COS[address_q];
      2'b10:   cos_value = POSITIVE_SIN[address_q];
      default: cos_value = NEGATIVE_SIN[address_q];
    endcase
  end

  always_comb begin
    unique case ({
      swap_q, sin_negative_q
    })
      2'b00:   sin_value = POSITIVE_SIN[address_q];
      2'b01:   sin_value = NEGATIVE_SIN[address_q];
      2'b10:   sin_value = POSITIVE_COS[address_q];
      default: sin_value = NEGATIVE_COS[address_q];
    endcase
  end

endmodule
