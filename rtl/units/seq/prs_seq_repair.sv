module prs_seq_repair
  import prs_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic                        core_clk,
    input logic                        core_rst_n,
    input prs_ecc_evt_t [ECC_SRCS-1:0] all_seq_ecc_evt,

    // shadow read
    output logic                    rep_req,
    output logic [      SLOT_W-1:0] rep_slot,
    output logic [IMAGE_ADDR_W-1:0] rep_addr,
    input  logic                    rep_rvalid,
    input  logic [            31:0] rep_rdata,
    input  logic                    rep_runcorr,

    // rewrite of the failing words
    output logic        repair_valid,
    output prs_cfg_wr_t repair_cfg,
    output logic        overflow
);

  localparam int unsigned INDEX_W = 9;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + ECC_SRCS + 1);
  localparam int unsigned CAL_ROW = 8;

  typedef struct packed {
    prs_table_e         table_id;
    logic [SLOT_W-1:0]  slot;
    logic [INDEX_W-1:0] first;
    logic [INDEX_W-1:0] last;
  } repair_t;

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("DEPTH must be a power of two so that the pointers wrap");
  end

  logic       [ECC_SRCS-1:0]              hit;
  repair_t    [ECC_SRCS-1:0]              hit_req;
  logic       [ECC_SRCS-1:0]              in_valid_q;
  repair_t    [ECC_SRCS-1:0]              in_req_q;

  repair_t    [   DEPTH-1:0]              entry_q;
  logic       [   DEPTH-1:0]              entry_valid_q;
  logic       [   PTR_W-1:0]              head_q;
  logic       [   PTR_W-1:0]              tail_q;
  logic       [ COUNT_W-1:0]              count_q;
  logic       [ECC_SRCS-1:0]              push;
  logic       [ECC_SRCS-1:0][COUNT_W-1:0] offset;
  logic       [ COUNT_W-1:0]              push_count;
  logic                                   pop;
  logic       [ COUNT_W-1:0]              count_next;

  logic                                   active_q;
  prs_table_e                             active_table_q;
  logic       [  SLOT_W-1:0]              active_slot_q;
  logic       [ INDEX_W-1:0]              active_end_q;
  logic       [ INDEX_W-1:0]              index_q;
  logic                                   active_last;
  prs_table_e                             issue_table_q;
  logic       [  SLOT_W-1:0]              issue_slot_q;
  logic       [ INDEX_W-1:0]              issue_index_q;

  function automatic logic [IMAGE_ADDR_W-1:0] table_base(input prs_table_e table_id);
    unique case (table_id)
      TBL_RWIN: return IMAGE_ADDR_W'(IMG_RWIN);
      TBL_DWIN: return IMAGE_ADDR_W'(IMG_DWIN);
      TBL_CAL:  return IMAGE_ADDR_W'(IMG_CAL);
      default:  return IMAGE_ADDR_W'(IMG_IQ);
    endcase
  endfunction

  // uncorrectable table reads, address {slot, index}
  // a report names only the first failing read of its cycle, so every word that the unit can read
  // in that cycle is rewritten: the eight banks of a calibration row, and every I/Q word of the
  // slot because the four lanes read their own receivers
  always_comb begin
    for (int source = 0; source < ECC_SRCS; source++) begin
      // only the ram, flag and address fields matter for a repair
      /* verilator lint_off UNUSEDSIGNAL */
      prs_ecc_evt_t evt;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [INDEX_W-1:0] index;
      evt = all_seq_ecc_evt[source];
      index = evt.addr[INDEX_W-1:0];
      hit[source] = 1'b0;
      hit_req[source] = '{
          table_id: TBL_RWIN,
          slot: evt.addr[INDEX_W+SLOT_W-1:INDEX_W],
          first: index,
          last: index
      };
      if (evt.uncorr) begin
        unique case (evt.ram)
          RAM_RWIN: begin
            hit[source] = 1'b1;
          end
          RAM_DWIN: begin
            hit[source] = index < INDEX_W'(IMG_DWIN_WORDS);
            hit_req[source].table_id = TBL_DWIN;
          end
          RAM_CAL: begin
            hit[source] = index < INDEX_W'(IMG_CAL_WORDS);
            hit_req[source].table_id = TBL_CAL;
            hit_req[source].first = index & ~INDEX_W'(CAL_ROW - 1);
            hit_req[source].last = index | INDEX_W'(CAL_ROW - 1);
          end
          RAM_IQ: begin
            hit[source] = index < INDEX_W'(IMG_IQ_WORDS);
            hit_req[source].table_id = TBL_IQ;
            hit_req[source].first = '0;
            hit_req[source].last = INDEX_W'(IMG_IQ_WORDS - 1);
          end
          default: hit[source] = 1'b0;
        endcase
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_valid_q <= '0;
      in_req_q   <= '0;
    end else begin
      in_valid_q <= hit;
      for (int source = 0; source < ECC_SRCS; source++) begin
        if (hit[source]) begin
          in_req_q[source] <= hit_req[source];
        end
      end
    end
  end

  // queue; a request that is already waiting is merged, because a failing word is read again and
  // again until its repair lands
  always_comb begin
    push_count = '0;
    for (int source = 0; source < ECC_SRCS; source++) begin
      logic waiting;
      waiting = 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        waiting |= entry_valid_q[entry] && entry_q[entry] == in_req_q[source];
      end
      for (int other = 0; other < source; other++) begin
        waiting |= in_valid_q[other] && in_req_q[other] == in_req_q[source];
      end
      push[source]   = in_valid_q[source] & ~waiting;
      offset[source] = push_count;
      if (push[source]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  assign active_last = active_q & (index_q == active_end_q);
  assign pop         = (count_q != '0) & (~active_q | active_last);
  assign count_next  = count_q + push_count - COUNT_W'(pop);
  assign overflow    = count_next > COUNT_W'(DEPTH);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      entry_q       <= '0;
      entry_valid_q <= '0;
    end else begin
      if (pop) begin
        entry_valid_q[head_q] <= 1'b0;
      end
      for (int source = 0; source < ECC_SRCS; source++) begin
        if (push[source]) begin
          entry_q[PTR_W'(tail_q+offset[source])]       <= in_req_q[source];
          entry_valid_q[PTR_W'(tail_q+offset[source])] <= 1'b1;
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

  // one shadow read per cycle, words of a request in index order
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_q       <= 1'b0;
      active_table_q <= TBL_RWIN;
      active_slot_q  <= '0;
      active_end_q   <= '0;
      index_q        <= '0;
    end else if (pop) begin
      active_q       <= 1'b1;
      active_table_q <= entry_q[head_q].table_id;
      active_slot_q  <= entry_q[head_q].slot;
      active_end_q   <= entry_q[head_q].last;
      index_q        <= entry_q[head_q].first;
    end else if (active_last) begin
      active_q <= 1'b0;
    end else if (active_q) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign rep_req  = active_q;
  assign rep_slot = active_slot_q;
  assign rep_addr = table_base(active_table_q) + IMAGE_ADDR_W'(index_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issue_table_q <= TBL_RWIN;
      issue_slot_q  <= '0;
      issue_index_q <= '0;
    end else if (rep_req) begin
      issue_table_q <= active_table_q;
      issue_slot_q  <= active_slot_q;
      issue_index_q <= index_q;
    end
  end

  // a word that fails in the shadow image too is not written
  assign repair_valid        = rep_rvalid & ~rep_runcorr;
  assign repair_cfg.table_id = issue_table_q;
  assign repair_cfg.slot     = issue_slot_q;
  assign repair_cfg.addr     = issue_index_q;
  assign repair_cfg.data     = rep_rdata;

endmodule
