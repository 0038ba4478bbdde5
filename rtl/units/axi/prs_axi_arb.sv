module prs_axi_arb #(
    parameter  int PORTS   = 4,
    localparam int INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  PORTS-1:0]      eligible,
    input  logic [  PORTS-1:0][1:0] prio,
    output logic                    grant_valid,
    output logic [  PORTS-1:0]      grant,
    output logic [INDEX_W-1:0]      grant_index
);

  logic [INDEX_W-1:0] last_q;
  logic [  PORTS-1:0] level_hit  [4];
  logic [  PORTS-1:0] contenders;

  // highest priority level with an eligible port
  always_comb begin
    for (int level = 0; level < 4; level++) begin
      for (int port = 0; port < PORTS; port++) begin
        level_hit[level][port] = eligible[port] && (prio[port] == 2'(level));
      end
    end

    if (|level_hit[3]) begin
      contenders = level_hit[3];
    end else if (|level_hit[2]) begin
      contenders = level_hit[2];
    end else if (|level_hit[1]) begin
      contenders = level_hit[1];
    end else begin
      contenders = level_hit[0];
    end
  end

  // round robin from the port after the last grant
  always_comb begin
    grant       = '0;
    grant_index = '0;
    grant_valid = 1'b0;
    for (int step = 1; step <= PORTS; step++) begin
      int port;
      port = int'(last_q) + step;
      if (port >= PORTS) begin
        port = port - PORTS;
      end
      if (!grant_valid && contenders[port]) begin
        grant_valid = 1'b1;
        grant[port] = 1'b1;
        grant_index = INDEX_W'(port);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= INDEX_W'(PORTS - 1);
    end else if (grant_valid) begin
      last_q <= grant_index;
    end
  end

endmodule
