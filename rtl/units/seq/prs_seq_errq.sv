module prs_seq_errq
  import prs_pkg::*;
#(
    parameter int unsigned SOURCES = 6
) (
    input  logic                       core_clk,
    input  logic                       core_rst_n,
    input  prs_err_evt_t [SOURCES-1:0] evt_in,
    output prs_err_evt_t               seq_regs_err,
    output logic                       overflow
);

  // one waiting event per source; sources fire at most once every few cycles
  prs_err_evt_t [SOURCES-1:0] pend_q;
  logic         [SOURCES-1:0] serve;
  prs_err_evt_t               pick;
  prs_err_evt_t               out_q;

  always_comb begin
    serve = '0;
    pick  = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (pend_q[source].valid) begin
        serve         = '0;
        serve[source] = 1'b1;
        pick          = pend_q[source];
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pend_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (evt_in[source].valid && (!pend_q[source].valid || serve[source])) begin
          pend_q[source] <= evt_in[source];
        end else if (serve[source]) begin
          pend_q[source].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_q <= '0;
    end else begin
      out_q <= pick;
    end
  end

  always_comb begin
    overflow = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      overflow |= evt_in[source].valid & pend_q[source].valid & ~serve[source];
    end
  end

  assign seq_regs_err = out_q;

endmodule
