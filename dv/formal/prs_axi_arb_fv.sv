module prs_axi_arb_fv #(
    parameter int PORTS = 4,
    localparam int INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  PORTS-1:0]      eligible,
    input logic [  PORTS-1:0][1:0] prio,
    input logic                    grant_valid,
    input logic [  PORTS-1:0]      grant,
    input logic [INDEX_W-1:0]      grant_index
);

  localparam int WAIT_W = $clog2(PORTS + 1);

  logic started_q = 1'b0;
  logic [PORTS-1:0][1:0] prio_q;

  // priorities are register settings, fixed from reset here
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    prio_q    <= prio_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (prio == prio_q);
  end

  // grants that went to other ports of the same level while a port waited at the top level
  logic [1:0] top_level;
  logic [PORTS-1:0] waiting;
  logic [PORTS-1:0][WAIT_W-1:0] passed_q;

  always_comb begin
    top_level = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (eligible[port] && prio[port] > top_level) begin
        top_level = prio[port];
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      waiting[port] = eligible[port] && prio[port] == top_level;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (!waiting[port] || grant[port]) begin
          passed_q[port] <= '0;
        end else if (grant_valid) begin
          passed_q[port] <= passed_q[port] + 1'b1;
        end
      end
    end
  end

  // properties
  logic [PORTS-1:0] bound_kept;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      bound_kept[port] = passed_q[port] <= WAIT_W'(PORTS - 1);
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      a_grant_one_hot : assert (grant_valid ? (grant == (PORTS'(1) << grant_index)) : (grant == '0));
      a_grant_eligible : assert (!grant_valid || (eligible[grant_index] && prio[grant_index] == top_level));
      a_grant_when_asked : assert (grant_valid == (|eligible));
      a_round_robin_bound : assert (&bound_kept);
    end
  end

endmodule
