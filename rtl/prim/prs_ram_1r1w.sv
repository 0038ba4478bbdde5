module prs_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int DATA_W = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [DATA_W-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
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

  // fakeregfile macros and their area in 0.001 um2 with the 2 um placement halo
  localparam int MACRO_COUNT = 3;
  localparam int MACRO_DEPTHS[MACRO_COUNT] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[MACRO_COUNT] = '{64, 64, 46};
  localparam longint MACRO_AREAS[MACRO_COUNT] = '{464736, 395520, 209664};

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

  // encode and inject
  prs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_in (wdata),
      .code_out(write_code)
  );

  // one flip per arm, so a level held across several writes corrupts only the first
  assign inject = we & inj_arm & ~inj_used_q;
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

  // storage, a read of the address being written returns the old word
  if (DEPTH * CODE_W <= FLOP_LIMIT_BITS) begin : g_flop
    prs_ram_core_flop_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_core (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(store_code),
        .re   (re),
        .raddr(raddr),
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

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [TILED_W-1:0] tiled_wdata;
    // padding bits above CODE_W are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][TILED_W-1:0] tiled_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_waddr = MACRO_ADDR_W'(waddr);
    assign macro_raddr = MACRO_ADDR_W'(raddr);
    assign tiled_wdata = TILED_W'(store_code);

    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(waddr >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(raddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (re) begin
        read_row_q <= read_row;
      end
    end

    assign read_code = tiled_rdata[read_row_q][CODE_W-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = we & (write_row == ROW_W'(row));
      assign row_read  = re & (read_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = tiled_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tiled_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(tile_rdata),
                .raddr_in (macro_raddr),
                .ren_in   (row_read),
                .wdata_in (tile_wdata),
                .waddr_in (macro_waddr),
                .wen_in   (row_write),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(tile_rdata),
                .raddr_in (macro_raddr),
                .ren_in   (row_read),
                .wdata_in (tile_wdata),
                .waddr_in (macro_waddr),
                .wen_in   (row_write),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(tile_rdata),
                .raddr_in (macro_raddr),
                .ren_in   (row_read),
                .wdata_in (tile_wdata),
                .waddr_in (macro_waddr),
                .wen_in   (row_write),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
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
      read_valid_q <= re;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (re) begin
      read_addr_q <= raddr;
    end
  end

  assign ecc_corr   = read_valid_q & corrected;
  assign ecc_uncorr = read_valid_q & uncorrectable;
  assign ecc_addr   = read_addr_q;

endmodule
