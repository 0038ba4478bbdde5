module prs_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int DATA_W = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    // valid in the cycle after a read only, because the macros do not hold it
    output logic [DATA_W-1:0] rdata,
    output logic              ecc_corr,
    output logic              ecc_uncorr,
    output logic [ADDR_W-1:0] ecc_addr,
    input  logic              inj_arm,
    input  logic              inj_double,
    output logic              inj_done
);

  localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int FLOP_LIMIT_BITS = 4096;

  // fakeram7 macros and their area in 0.001 um2 with the 2 um placement halo
  localparam int MACRO_COUNT = 9;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{39, 256, 32, 34, 64, 256, 21, 25, 28};
  localparam longint MACRO_AREAS[MACRO_COUNT] = '{
      4150698,
      3278000,
      568560,
      594780,
      530432,
      1892300,
      144552,
      171100,
      186300
  };

  // tiling: the macro whose depth by width tiles take the least total area, first on a tie
  function automatic int pick_macro();
    int best;
    int rows;
    int columns;
    longint area;
    longint best_area;
    best = 0;
    best_area = 0;
    for (int index = 0; index < MACRO_COUNT; index++) begin
      rows = (DEPTH + MACRO_DEPTHS[index] - 1) / MACRO_DEPTHS[index];
      columns = (CODE_W + MACRO_WIDTHS[index] - 1) / MACRO_WIDTHS[index];
      area = longint'(rows) * longint'(columns) * MACRO_AREAS[index];
      if (index == 0 || area < best_area) begin
        best = index;
        best_area = area;
      end
    end
    return best;
  endfunction

  logic write_en;
  logic read_en;
  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] flip_mask;
  logic [CODE_W-1:0] store_code;
  logic [CODE_W-1:0] read_code;
  logic inject;
  logic inj_used_q;
  logic inj_done_q;
  logic read_valid_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic corrected;
  logic uncorrectable;

  assign write_en = req & we;
  assign read_en  = req & ~we;

  // encode and inject
  prs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_in (wdata),
      .code_out(write_code)
  );

  // one flip per arm, so a level held across several writes corrupts only the first
  assign inject = write_en & inj_arm & ~inj_used_q;
  assign flip_mask = !inject ? '0 : (inj_double ? CODE_W'(3) : CODE_W'(1));
  assign store_code = write_code ^ flip_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_used_q <= 1'b0;
    end else if (inject || !inj_arm) begin
      inj_used_q <= inject;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inject;
    end
  end

  assign inj_done = inj_done_q;

  // storage
  if (DEPTH * CODE_W <= FLOP_LIMIT_BITS) begin : g_flop
    prs_ram_core_flop #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_core (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(store_code),
        .rdata(read_code)
    );
  end else begin : g_macro
    localparam int MACRO = pick_macro();
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (CODE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_select;
    logic [ROW_W-1:0] row_select_q;
    logic [TILED_W-1:0] tiled_wdata;
    // padding bits above CODE_W are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][TILED_W-1:0] tiled_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr  = MACRO_ADDR_W'(addr);
    assign tiled_wdata = TILED_W'(store_code);

    if (ROWS > 1) begin : g_rows
      assign row_select = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_select = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_select_q <= '0;
      end else if (read_en) begin
        row_select_q <= row_select;
      end
    end

    assign read_code = tiled_rdata[row_select_q][CODE_W-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = req & (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = tiled_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tiled_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          3: begin : g_256x34
            fakeram7_256x34 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_enable)
            );
          end
        endcase
      end
    end
  end

  // decode and report
  prs_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_in      (read_code),
      .data_out     (rdata),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (read_en) begin
      read_addr_q <= addr;
    end
  end

  assign ecc_corr   = read_valid_q & corrected;
  assign ecc_uncorr = read_valid_q & uncorrectable;
  assign ecc_addr   = read_addr_q;

endmodule
