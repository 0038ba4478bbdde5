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

  localparam int LEVELS = 4;

  logic [LEVELS-1:0][INDEX_W-1:0] last_q;
  logic [ PORTS-1:0]              level_hit  [LEVELS];
  logic [ PORTS-1:0]              contenders;
  logic [       1:0]              top_level;

  // highest priority level with an eligible port
  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int port = 0; port < PORTS; port++) begin
        level_hit[level][port] = eligible[port] && (prio[port] == 2'(level));
      end
    end

    if (|level_hit[3]) begin
      top_level = 2'd3;
    end else if (|level_hit[2]) begin
      top_level = 2'd2;
    end else if (|level_hit[1]) begin
      top_level = 2'd1;
    end else begin
      top_level = 2'd0;
    end
    contenders = level_hit[top_level];
  end

  // round robin within the level, from the port after that level's last grant
  always_comb begin
    grant       = '0;
    grant_index = '0;
    grant_valid = 1'b0;
    for (int step = 1; step <= PORTS; step++) begin
      int port;
      port = int'(last_q[top_level]) + step;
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

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_q[level] <= INDEX_W'(PORTS - 1);
      end else if (grant_valid && top_level == 2'(level)) begin
        last_q[level] <= grant_index;
      end
    end
  end

endmodule
