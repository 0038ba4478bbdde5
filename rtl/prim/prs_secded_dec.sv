module prs_secded_dec #(
    parameter  int DATA_W  = 32,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code_in,
    output logic [DATA_W-1:0] data_out,
    output logic              corrected,
    output logic              uncorrectable
);

  typedef logic [DATA_W-1:0][CHECK_W-1:0] column_table_t;
  typedef logic [CHECK_W-1:0][DATA_W-1:0] row_table_t;

  // same column order as prs_secded_enc
  function automatic column_table_t column_table();
    column_table_t columns = '0;
    int count = 0;
    for (int weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int value = 0; value < 2 ** CHECK_W; value++) begin
        if ($countones(value) == weight && count < DATA_W) begin
          columns[count] = CHECK_W'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  function automatic row_table_t row_table(column_table_t columns);
    row_table_t rows = '0;
    for (int row = 0; row < CHECK_W; row++) begin
      for (int column = 0; column < DATA_W; column++) begin
        rows[row][column] = columns[column][row];
      end
    end
    return rows;
  endfunction

  localparam column_table_t COLUMNS = column_table();
  localparam row_table_t ROWS = row_table(COLUMNS);

  logic [DATA_W-1:0] data_received;
  logic [CHECK_W-1:0] check_received;
  logic [CHECK_W-1:0] syndrome;
  logic [DATA_W-1:0] data_flip;
  logic check_flip;

  assign data_received  = code_in[DATA_W-1:0];
  assign check_received = code_in[CODE_W-1:DATA_W];

  // syndrome
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      syndrome[row] = check_received[row] ^ (^(data_received & ROWS[row]));
    end
  end

  // locate and correct
  for (genvar column = 0; column < DATA_W; column++) begin : g_locate
    assign data_flip[column] = syndrome == COLUMNS[column];
  end

  // exactly one syndrome bit set: a flipped check bit
  assign check_flip = (|syndrome) & ~(|(syndrome & (syndrome - CHECK_W'(1))));
  assign data_out = data_received ^ data_flip;
  assign corrected = check_flip | (|data_flip);
  assign uncorrectable = (|syndrome) & ~corrected;

endmodule
