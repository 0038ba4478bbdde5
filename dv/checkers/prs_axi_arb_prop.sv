/* verilator lint_off SYNCASYNCNET */
module prs_axi_arb_prop #(
    parameter  int PORTS   = 4,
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

  // Grants to other ports of the same level are counted while a port waits at the top level.
  // A change of priorities starts the count again.
  logic [1:0] top_level;
  logic [PORTS-1:0] waiting;
  logic [PORTS-1:0][1:0] prio_q;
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
      prio_q   <= '0;
      passed_q <= '0;
    end else begin
      prio_q <= prio;
      for (int port = 0; port < PORTS; port++) begin
        if (!waiting[port] || grant[port] || prio != prio_q) begin
          passed_q[port] <= '0;
        end else if (grant_valid) begin
          passed_q[port] <= passed_q[port] + 1'b1;
        end
      end
    end
  end

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant == (grant_valid ? (PORTS'(1) << grant_index) : '0));

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> eligible[grant_index] && prio[grant_index] == top_level);

  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|eligible));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_round_robin_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[port] <= WAIT_W'(PORTS - 1));
  end

endmodule
