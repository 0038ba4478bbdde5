module prs_cfar_select #(
    parameter int COUNT = 16
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   step,
    input  logic [COUNT-1:0][31:0] values,
    input  logic [COUNT-1:0]       valid,
    input  logic [      5:0]       rank,
    output logic [     31:0]       selected
);

  localparam int RANK_W = $clog2(COUNT) + 1;

  // inputs
  logic [COUNT-1:0][31:0] values_q;
  logic [COUNT-1:0] valid_q;
  logic [5:0] rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      values_q <= '0;
      valid_q  <= '0;
      rank_q   <= '0;
    end else if (step) begin
      values_q <= values;
      valid_q  <= valid;
      rank_q   <= rank;
    end
  end

  // one comparison per pair orders every cell, equal values by position
  logic [COUNT-1:0][COUNT-1:0] ahead;
  logic [COUNT-1:0][COUNT-1:0] ahead_q;
  logic [COUNT-1:0][31:0] values_1_q;
  logic [5:0] rank_1_q;

  always_comb begin
    ahead = '0;
    for (int a = 0; a < COUNT; a++) begin
      for (int b = a + 1; b < COUNT; b++) begin
        logic not_above;
        not_above   = values_q[a] <= values_q[b];
        ahead[a][b] = valid_q[a] && (!valid_q[b] || not_above);
        ahead[b][a] = valid_q[b] && (!valid_q[a] || !not_above);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      values_1_q <= '0;
      rank_1_q <= '0;
    end else if (step) begin
      ahead_q <= ahead;
      values_1_q <= values_q;
      rank_1_q <= rank_q;
    end
  end

  // position of every cell in the sorted order
  logic [COUNT-1:0][RANK_W-1:0] position;
  logic [COUNT-1:0][RANK_W-1:0] position_q;
  logic [COUNT-1:0][31:0] values_2_q;
  logic [5:0] rank_2_q;
  logic [COUNT-1:0] valid_2_q;
  logic [COUNT-1:0] valid_1_q;

  always_comb begin
    for (int b = 0; b < COUNT; b++) begin
      position[b] = '0;
      for (int a = 0; a < COUNT; a++) begin
        position[b] = position[b] + RANK_W'(ahead_q[a][b]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1_q <= '0;
    end else if (step) begin
      valid_1_q <= valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      values_2_q <= '0;
      rank_2_q   <= '0;
      valid_2_q  <= '0;
    end else if (step) begin
      position_q <= position;
      values_2_q <= values_1_q;
      rank_2_q   <= rank_1_q;
      valid_2_q  <= valid_1_q;
    end
  end

  // the cell whose position is the rank asked for, counted from 1
  logic [31:0] pick;

  always_comb begin
    pick = '0;
    for (int b = 0; b < COUNT; b++) begin
      if (valid_2_q[b] && 6'(position_q[b]) + 6'd1 == rank_2_q) begin
        pick = pick | values_2_q[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected <= '0;
    end else if (step) begin
      selected <= pick;
    end
  end

endmodule
