module prs_seq_crc #(
    parameter  int unsigned WORDS  = 1,
    localparam int unsigned DATA_W = 32 * WORDS
) (
    input  logic [      31:0] crc_in,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc_out
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB88320;
  localparam int unsigned IN_W = DATA_W + 32;

  // reflected crc-32, bytes least significant first, all words in one cycle
  function automatic logic [31:0] crc_serial(input logic [31:0] crc_start,
                                             input logic [DATA_W-1:0] bits);
    logic [31:0] crc;
    logic feedback;
    crc = crc_start;
    for (int bit_index = 0; bit_index < int'(DATA_W); bit_index++) begin
      feedback = crc[0] ^ bits[bit_index];
      crc = {1'b0, crc[31:1]};
      if (feedback) begin
        crc = crc ^ POLY_REFLECTED;
      end
    end
    return crc;
  endfunction

  // the step is linear, so each output bit is the parity of a constant selection of
  // {data, crc_in}; written as parity trees rather than the serial loop to keep the depth
  // near log2 of the input width
  function automatic logic [31:0][IN_W-1:0] crc_matrix();
    logic [31:0][IN_W-1:0] matrix;
    logic [IN_W-1:0] basis;
    logic [31:0] column;
    for (int output_index = 0; output_index < 32; output_index++) begin
      matrix[output_index] = '0;
    end
    for (int input_index = 0; input_index < int'(IN_W); input_index++) begin
      basis = '0;
      basis[input_index] = 1'b1;
      column = crc_serial(basis[31:0], basis[IN_W-1:32]);
      for (int output_index = 0; output_index < 32; output_index++) begin
        matrix[output_index][input_index] = column[output_index];
      end
    end
    return matrix;
  endfunction

  localparam logic [31:0][IN_W-1:0] MATRIX = crc_matrix();

  always_comb begin
    for (int output_index = 0; output_index < 32; output_index++) begin
      crc_out[output_index] = ^(MATRIX[output_index] &{data, crc_in});
    end
  end

endmodule
