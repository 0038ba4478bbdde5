module prs_cfar_fifo #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 232
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     push,
    input  logic [        WIDTH-1:0] push_data,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic [        WIDTH-1:0] out_data,
    output logic [  $clog2(DEPTH):0] count,
    output logic                     ecc_corr,
    output logic                     ecc_uncorr,
    output logic [$clog2(DEPTH)-1:0] ecc_addr,
    input  logic                     inj_arm,
    input  logic                     inj_double,
    output logic                     inj_done
);

  localparam int PTR_W = $clog2(DEPTH);

  // count covers the ram and the two-entry output stage
  logic [PTR_W:0] count_q;
  logic [PTR_W:0] write_ptr_q;
  logic [PTR_W:0] read_ptr_q;
  logic [PTR_W:0] stored;
  logic ram_read;
  logic ram_data_valid_q;
  logic [WIDTH-1:0] ram_rdata;
  logic ram_ecc_corr;
  logic ram_ecc_uncorr;
  logic [PTR_W-1:0] ram_ecc_addr;
  logic [1:0] stage_count_q;
  logic stage_head_q;
  logic stage_tail_q;
  logic [1:0][WIDTH-1:0] stage_q;
  logic pop;

  assign stored   = write_ptr_q - read_ptr_q;
  assign ram_read = stored != '0 && (2'(stage_count_q) + 2'(ram_data_valid_q) < 2'd2);
  assign pop      = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  prs_ram_1r1w #(
      .DEPTH (DEPTH),
      .DATA_W(WIDTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (push),
      .waddr     (write_ptr_q[PTR_W-1:0]),
      .wdata     (push_data),
      .re        (ram_read),
      .raddr     (read_ptr_q[PTR_W-1:0]),
      .rdata     (ram_rdata),
      .ecc_corr  (ram_ecc_corr),
      .ecc_uncorr(ram_ecc_uncorr),
      .ecc_addr  (ram_ecc_addr),
      .inj_arm   (inj_arm),
      .inj_double(inj_double),
      .inj_done  (inj_done)
  );

  // the ecc report is registered, because the decode of the wide word leaves no time for the
  // report merge behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
      ecc_addr   <= '0;
    end else begin
      ecc_corr   <= ram_ecc_corr;
      ecc_uncorr <= ram_ecc_uncorr;
      ecc_addr   <= ram_ecc_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_data_valid_q <= 1'b0;
      stage_count_q    <= '0;
      stage_head_q     <= 1'b0;
      stage_tail_q     <= 1'b0;
    end else begin
      ram_data_valid_q <= ram_read;
      if (ram_data_valid_q) begin
        stage_tail_q <= ~stage_tail_q;
      end
      if (pop) begin
        stage_head_q <= ~stage_head_q;
      end
      stage_count_q <= stage_count_q + 2'(ram_data_valid_q) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_data_valid_q) begin
      stage_q[stage_tail_q] <= ram_rdata;
    end
  end

  assign out_valid = stage_count_q != '0;
  assign out_data  = stage_q[stage_head_q];

  // the count is kept in a register of its own, because the full flag behind it holds back the
  // whole cfar evaluation in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;

endmodule
