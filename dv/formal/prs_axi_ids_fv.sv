module prs_axi_ids_fv
  import prs_pkg::*;
#(
    parameter int PORTS = 4,
    parameter int HELD_W = AXI_ID_W + 1,
    localparam int PORT_W = $clog2(PORTS)
) (
    input logic                                     core_clk,
    input logic                                     core_rst_n,
    input prs_axi_port_cfg_t [    PORTS-1:0]        port_cfg,
    input logic                                     grant_valid,
    input logic              [    PORTS-1:0]        grant,
    input logic              [   PORT_W-1:0]        grant_port,
    input logic              [ AXI_ID_W-1:0]        alloc_id,
    input logic                                     addr_valid,
    input logic                                     addr_ready,
    input logic              [ AXI_ID_W-1:0]        addr_id,
    input logic                                     resp_valid,
    input logic                                     resp_ready,
    input logic              [ AXI_ID_W-1:0]        resp_id,
    input logic                                     resp_last,
    input logic              [    PORTS-1:0]        answer,
    input logic              [    PORTS-1:0][HELD_W-1:0] held,
    input logic                                     err_valid,
    input logic                                     err_grant
);

  localparam int ANSWER_W = 3;
  localparam int ANSWER_LATENCY = 2;

  logic started_q = 1'b0;
  prs_axi_port_cfg_t [PORTS-1:0] cfg_q;

  // port settings picked by the solver and fixed from reset
  always_ff @(posedge core_clk) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_q;
  end

  // bursts by id: granted until the last response, on the bus from the address handshake
  logic [AXI_NUM_IDS-1:0] granted_q;
  logic [AXI_NUM_IDS-1:0] issued_q;
  logic [AXI_NUM_IDS-1:0][PORT_W-1:0] owner_q;
  logic resp_done;

  assign resp_done = resp_valid && resp_ready && resp_last;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      granted_q <= '0;
      issued_q  <= '0;
      owner_q   <= '0;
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
    end
  end

  // environment
  // memory answers only bursts on the bus, and an error report is taken only when offered
  always_comb begin
    if (!started_q) begin
      assume (!core_rst_n);
    end
    assume (port_cfg == cfg_q);
    assume (!resp_valid || issued_q[resp_id]);
    assume (!err_grant || err_valid);
  end

  // answers owed to each port for bursts the memory has finished
  logic [PORTS-1:0][ANSWER_W-1:0] owed_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owed_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        owed_q[port] <= owed_q[port] + ANSWER_W'(resp_done && owner_q[resp_id] == PORT_W'(port))
                        - ANSWER_W'(answer[port]);
      end
    end
  end

  // ids held in all
  logic [HELD_W+1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int port = 0; port < PORTS; port++) begin
      held_total += (HELD_W + 2)'(held[port]);
    end
  end

  // properties
  logic [PORTS-1:0] held_ok;
  logic [PORTS-1:0] answer_ok;
  logic [PORTS-1:0] latency_ok;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      held_ok[port] = !grant[port] || held[port] < ((cfg_q[port].limit == '0) ? HELD_W'(AXI_NUM_IDS) :
                      HELD_W'(cfg_q[port].limit));
      answer_ok[port] = !answer[port] || owed_q[port] != '0;
      latency_ok[port] = owed_q[port] <= ANSWER_W'(ANSWER_LATENCY);
    end
  end

  always_comb begin
    if (started_q && core_rst_n) begin
      a_grant_free_id : assert (!grant_valid || !granted_q[alloc_id]);
      a_issue_granted_id : assert (!(addr_valid && addr_ready) || (granted_q[addr_id] && !issued_q[addr_id]));
      a_held_total : assert (held_total <= (HELD_W + 2)'(AXI_NUM_IDS));
      a_grant_below_limit : assert (&held_ok);
      a_answer_once : assert (&answer_ok);
      a_answer_latency : assert (&latency_ok);
    end
  end

endmodule
