module prs_seq_crc (
    input  logic [31:0] crc_in,
    input  logic [31:0] word,
    output logic [31:0] crc_out
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB88320;

  // reflected crc-32, bytes least significant first, one word per cycle
  always_comb begin
    logic [31:0] crc;
    logic feedback;
    crc = crc_in;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      feedback = crc[0] ^ word[bit_index];
      crc = {1'b0, crc[31:1]};
      if (feedback) begin
        crc = crc ^ POLY_REFLECTED;
      end
    end
    crc_out = crc;
  end

endmodule
