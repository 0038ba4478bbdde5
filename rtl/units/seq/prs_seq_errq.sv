module prs_seq_errq
  import prs_pkg::*;
#(
    parameter int unsigned SOURCES = 6,
    parameter int unsigned DEPTH   = 8
) (
    input  logic                       core_clk,
    input  logic                       core_rst_n,
    input  prs_err_evt_t [SOURCES-1:0] evt_in,
    output prs_err_evt_t               seq_regs_err,
    output logic                       busy,
    output logic                       overflow
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + SOURCES + 1);

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("DEPTH must be a power of two so that the pointers wrap");
  end

  prs_err_evt_t [  DEPTH-1:0]              entry_q;
  logic         [  PTR_W-1:0]              head_q;
  logic         [  PTR_W-1:0]              tail_q;
  logic         [COUNT_W-1:0]              count_q;
  prs_err_evt_t                            out_q;

  logic         [SOURCES-1:0][COUNT_W-1:0] offset;
  logic         [COUNT_W-1:0]              push_count;
  logic                                    pop;
  logic         [COUNT_W-1:0]              count_next;

  // every valid source of a cycle takes the next free entry, lowest source first
  always_comb begin
    push_count = '0;
    for (int source = 0; source < SOURCES; source++) begin
      offset[source] = push_count;
      if (evt_in[source].valid) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  assign pop        = count_q != '0;
  assign count_next = count_q + push_count - COUNT_W'(pop);
  assign overflow   = count_next > COUNT_W'(DEPTH);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      entry_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (evt_in[source].valid) begin
          entry_q[PTR_W'(tail_q+offset[source])] <= evt_in[source];
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(push_count);
      count_q <= count_next;
    end
  end

  // one report a cycle into the error log
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_q <= '0;
    end else if (pop) begin
      out_q <= entry_q[head_q];
    end else begin
      out_q.valid <= 1'b0;
    end
  end

  assign seq_regs_err = out_q;
  assign busy         = count_q > COUNT_W'(1);

endmodule
