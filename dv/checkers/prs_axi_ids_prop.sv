/* verilator lint_off SYNCASYNCNET */
module prs_axi_ids_prop
  import prs_pkg::*;
#(
    parameter  int PORTS  = 4,
    parameter  int HELD_W = AXI_ID_W + 1,
    localparam int PORT_W = $clog2(PORTS)
) (
    input logic                                          core_clk,
    input logic                                          core_rst_n,
    input prs_axi_port_cfg_t [PORTS-1:0]                 port_cfg,
    input logic                                          grant_valid,
    input logic              [PORTS-1:0]                 grant,
    input logic              [PORT_W-1:0]                grant_port,
    input logic              [AXI_ID_W-1:0]              alloc_id,
    input logic                                          addr_valid,
    input logic                                          addr_ready,
    input logic              [AXI_ID_W-1:0]              addr_id,
    input logic                                          resp_valid,
    input logic                                          resp_ready,
    input logic              [AXI_ID_W-1:0]              resp_id,
    input logic                                          resp_last,
    input logic              [PORTS-1:0]                 answer,
    input logic              [PORTS-1:0][HELD_W-1:0]     held
);

  localparam int ANSWER_W = 3;
  localparam int ANSWER_LATENCY = 2;

  // bursts by id: granted until the last response, on the bus from the address handshake
  logic [AXI_NUM_IDS-1:0] granted_q;
  logic [AXI_NUM_IDS-1:0] issued_q;
  logic [AXI_NUM_IDS-1:0][PORT_W-1:0] owner_q;
  logic [PORTS-1:0][ANSWER_W-1:0] owed_q;
  logic [HELD_W+1:0] held_total;
  logic resp_done;

  assign resp_done = resp_valid && resp_ready && resp_last;

  always_comb begin
    held_total = '0;
    for (int port = 0; port < PORTS; port++) begin
      held_total += (HELD_W + 2)'(held[port]);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      granted_q <= '0;
      issued_q  <= '0;
      owner_q   <= '0;
      owed_q    <= '0;
    end else begin
      for (int id = 0; id < AXI_NUM_IDS; id++) begin
        if (grant_valid && alloc_id == AXI_ID_W'(id)) begin
          granted_q[id] <= 1'b1;
          owner_q[id]   <= grant_port;
        end else if (resp_done && resp_id == AXI_ID_W'(id)) begin
          granted_q[id] <= 1'b0;
        end
        if (addr_valid && addr_ready && addr_id == AXI_ID_W'(id)) begin
          issued_q[id] <= 1'b1;
        end else if (resp_done && resp_id == AXI_ID_W'(id)) begin
          issued_q[id] <= 1'b0;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        owed_q[port] <= owed_q[port] + ANSWER_W'(resp_done && owner_q[resp_id] == PORT_W'(port))
                        - ANSWER_W'(answer[port]);
      end
    end
  end

  a_grant_free_id :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) grant_valid |-> !granted_q[alloc_id]);

  a_issue_granted_id :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      addr_valid && addr_ready |-> granted_q[addr_id] && !issued_q[addr_id]);

  a_held_total :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) held_total <= (HELD_W + 2)'(AXI_NUM_IDS));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_grant_below_limit :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        grant[port] |-> held[port] < ((port_cfg[port].limit == '0) ? HELD_W'(AXI_NUM_IDS) :
        HELD_W'(port_cfg[port].limit)));

    a_answer_once :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) answer[port] |-> owed_q[port] != '0);

    a_answer_latency :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
        owed_q[port] <= ANSWER_W'(ANSWER_LATENCY));
  end

  // the memory model answers only bursts on the bus
  a_response_issued :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) resp_valid |-> issued_q[resp_id]);

endmodule
