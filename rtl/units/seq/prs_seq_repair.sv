module prs_seq_repair
  import prs_pkg::*;
(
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

    // rewrite of the failing word
    output logic        repair_valid,
    output prs_cfg_wr_t repair_cfg
);

  localparam int unsigned INDEX_W = 9;

  logic       [ECC_SRCS-1:0]              pend_q;
  prs_table_e [ECC_SRCS-1:0]              pend_table_q;
  logic       [ECC_SRCS-1:0][ SLOT_W-1:0] pend_slot_q;
  logic       [ECC_SRCS-1:0][INDEX_W-1:0] pend_index_q;

  logic       [ECC_SRCS-1:0]              hit;
  prs_table_e [ECC_SRCS-1:0]              hit_table;
  logic       [ECC_SRCS-1:0]              serve;
  prs_table_e                             pick_table;
  logic       [  SLOT_W-1:0]              pick_slot;
  logic       [ INDEX_W-1:0]              pick_index;
  prs_table_e                             issue_table_q;
  logic       [  SLOT_W-1:0]              issue_slot_q;
  logic       [ INDEX_W-1:0]              issue_index_q;

  function automatic logic [IMAGE_ADDR_W-1:0] table_base(input prs_table_e table_id);
    unique case (table_id)
      TBL_RWIN: return IMAGE_ADDR_W'(IMG_RWIN);
      TBL_DWIN: return IMAGE_ADDR_W'(IMG_DWIN);
      TBL_CAL:  return IMAGE_ADDR_W'(IMG_CAL);
      TBL_IQ:   return IMAGE_ADDR_W'(IMG_IQ);
      default:  return IMAGE_ADDR_W'(IMG_BAND);
    endcase
  endfunction

  // uncorrectable table words, address {slot, index}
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
      hit_table[source] = TBL_RWIN;
      if (evt.uncorr) begin
        unique case (evt.ram)
          RAM_RWIN: begin
            hit[source] = 1'b1;
            hit_table[source] = TBL_RWIN;
          end
          RAM_DWIN: begin
            hit[source] = index < INDEX_W'(IMG_DWIN_WORDS);
            hit_table[source] = TBL_DWIN;
          end
          RAM_CAL: begin
            hit[source] = index < INDEX_W'(IMG_CAL_WORDS);
            hit_table[source] = TBL_CAL;
          end
          RAM_IQ: begin
            hit[source] = index < INDEX_W'(IMG_IQ_WORDS);
            hit_table[source] = TBL_IQ;
          end
          RAM_BAND: begin
            hit[source] = index < INDEX_W'(IMG_BAND_WORDS);
            hit_table[source] = TBL_BAND;
          end
          default: hit[source] = 1'b0;
        endcase
      end
    end
  end

  // one repair read per cycle, lowest source first
  always_comb begin
    serve      = '0;
    pick_table = TBL_RWIN;
    pick_slot  = '0;
    pick_index = '0;
    for (int source = ECC_SRCS - 1; source >= 0; source--) begin
      if (pend_q[source]) begin
        serve         = '0;
        serve[source] = 1'b1;
        pick_table    = pend_table_q[source];
        pick_slot     = pend_slot_q[source];
        pick_index    = pend_index_q[source];
      end
    end
  end

  assign rep_req  = |pend_q;
  assign rep_slot = pick_slot;
  assign rep_addr = table_base(pick_table) + IMAGE_ADDR_W'(pick_index);

  // a second error from one source while its repair waits is merged into the waiting one
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pend_q       <= '0;
      pend_table_q <= {ECC_SRCS{TBL_RWIN}};
      pend_slot_q  <= '0;
      pend_index_q <= '0;
    end else begin
      for (int source = 0; source < ECC_SRCS; source++) begin
        if (hit[source] && (!pend_q[source] || serve[source])) begin
          pend_q[source]       <= 1'b1;
          pend_table_q[source] <= hit_table[source];
          pend_slot_q[source]  <= all_seq_ecc_evt[source].addr[INDEX_W+SLOT_W-1:INDEX_W];
          pend_index_q[source] <= all_seq_ecc_evt[source].addr[INDEX_W-1:0];
        end else if (serve[source]) begin
          pend_q[source] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issue_table_q <= TBL_RWIN;
      issue_slot_q  <= '0;
      issue_index_q <= '0;
    end else if (rep_req) begin
      issue_table_q <= pick_table;
      issue_slot_q  <= pick_slot;
      issue_index_q <= pick_index;
    end
  end

  // a word that fails in the shadow image too is not written
  assign repair_valid        = rep_rvalid & ~rep_runcorr;
  assign repair_cfg.table_id = issue_table_q;
  assign repair_cfg.slot     = issue_slot_q;
  assign repair_cfg.addr     = issue_index_q;
  assign repair_cfg.data     = rep_rdata;

endmodule
