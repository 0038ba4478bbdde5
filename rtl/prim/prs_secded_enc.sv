module prs_secded_enc #(
    parameter  int DATA_W  = 32,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1,
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_in,
    output logic [CODE_W-1:0] code_out
);

  typedef logic [DATA_W-1:0][CHECK_W-1:0] column_table_t;
  typedef logic [CHECK_W-1:0][DATA_W-1:0] row_table_t;

  // hsiao columns: odd weight of three or more, by weight then by value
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

  localparam row_table_t ROWS = row_table(column_table());

  // CHECK_W is the least r with 2^(r-1) - r >= DATA_W
  if (2 ** (CHECK_W - 1) - CHECK_W < DATA_W || 2 ** (CHECK_W - 2) - (CHECK_W - 1) >= DATA_W)
  begin : g_width_check
    $fatal(1, "prs_secded_enc: unsupported DATA_W %0d", DATA_W);
  end

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      check[row] = ^(data_in & ROWS[row]);
    end
  end

  assign code_out = {check, data_in};

endmodule
