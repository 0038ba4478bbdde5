module prs_dfft_tr
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pipeline side
    input logic [1:0]                 write_en,
    input logic [3:0][          10:0] write_addr,
    input logic [3:0][SAMPLE_W*2-1:0] write_data,

    // write-back side
    input  logic                        read_en,
    input  logic                        read_side,
    input  logic [10:0]                 read_addr,
    output logic [ 3:0][SAMPLE_W*2-1:0] read_data,

    // ecc
    output logic [7:0]       ecc_corr,
    output logic [7:0]       ecc_uncorr,
    output logic [7:0][10:0] ecc_addr,
    input  logic [7:0]       inj_arm,
    input  logic             inj_double,
    output logic             inj_done
);

  localparam int BANKS = 4;
  localparam int DEPTH = 2048;

  logic read_side_q;
  logic [1:0][BANKS-1:0][SAMPLE_W*2-1:0] bank_rdata;
  logic [1:0][BANKS-1:0] bank_inj_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_side_q <= 1'b0;
    end else if (read_en) begin
      read_side_q <= read_side;
    end
  end

  // a side is either written by the pipelines or read out, never both
  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_read;

      assign bank_read = read_en && read_side == side[0];

      prs_ram_1p #(
          .DEPTH (DEPTH),
          .DATA_W(SAMPLE_W * 2)
      ) u_ram (
          .clk       (clk),
          .rst_n     (rst_n),
          .req       (write_en[side] || bank_read),
          .we        (write_en[side]),
          .addr      (write_en[side] ? write_addr[bank] : read_addr),
          .wdata     (write_data[bank]),
          .rdata     (bank_rdata[side][bank]),
          .ecc_corr  (ecc_corr[side*BANKS+bank]),
          .ecc_uncorr(ecc_uncorr[side*BANKS+bank]),
          .ecc_addr  (ecc_addr[side*BANKS+bank]),
          .inj_arm   (inj_arm[side*BANKS+bank]),
          .inj_double(inj_double),
          .inj_done  (bank_inj_done[side][bank])
      );
    end
  end

  assign read_data = bank_rdata[read_side_q];
  assign inj_done  = |bank_inj_done;

endmodule
