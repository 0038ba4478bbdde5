module prs_ram_chk #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic              read_en,
    input logic [ADDR_W-1:0] read_addr,
    input logic              ecc_corr,
    input logic              ecc_uncorr,
    input logic              inj_arm,
    input logic              inj_done
);

  logic inj_seen_q;

  // injection seen for the current arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_seen_q <= 1'b0;
    end else if (!inj_arm) begin
      inj_seen_q <= 1'b0;
    end else if (inj_done) begin
      inj_seen_q <= 1'b1;
    end
  end

  // requests
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {write_en, read_en, inj_arm, ecc_corr, ecc_uncorr, inj_done}
  ));

  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> !$isunknown(
      write_addr
  ) && int'(write_addr) < DEPTH);

  a_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> !$isunknown(
      read_addr
  ) && int'(read_addr) < DEPTH);

  // reports
  a_ecc_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ecc_corr && ecc_uncorr));

  a_ecc_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_corr || ecc_uncorr |-> $past(read_en));

  a_inj_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |-> $past(write_en && inj_arm));

  a_inj_once_per_arm :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |-> !inj_seen_q);

endmodule
