module prs_rfft_delay #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 40,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              advance,
    input  logic [ WIDTH-1:0] write_entry,
    output logic [ WIDTH-1:0] head_entry,
    output logic              head_known,
    output logic              head_failed,
    output logic              ecc_corr,
    output logic [ADDR_W-1:0] ecc_addr,
    input  logic              inj_arm,
    input  logic              inj_double,
    output logic              inj_done
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [ADDR_W-1:0] pointer_q;
  logic [ADDR_W-1:0] pointer_next;
  logic              primed_q;

  assign pointer_next = (pointer_q == LAST) ? '0 : pointer_q + 1'b1;

  // the head is the entry written DEPTH advances ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance) begin
      pointer_q <= pointer_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else if (advance && pointer_q == LAST) begin
      primed_q <= 1'b1;
    end
  end

  assign head_known = primed_q;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [WIDTH-1:0] entries[DEPTH];

    // pipeline storage, unknown contents are masked by head_known
    always_ff @(posedge clk) begin
      if (advance) begin
        entries[pointer_q] <= write_entry;
      end
    end

    assign head_entry  = entries[pointer_q];
    assign head_failed = 1'b0;
    assign ecc_corr    = 1'b0;
    assign ecc_addr    = '0;
    assign inj_done    = 1'b0;

    // injection targets the first ram instance, which is never a flop line
    logic unused_inj;
    assign unused_inj = inj_arm ^ inj_double;
  end else begin : g_ram
    logic              read_enable;
    logic              read_pending_q;
    logic [ WIDTH-1:0] read_data;
    logic [ WIDTH-1:0] hold_q;
    logic              hold_failed_q;
    logic              read_failed;
    logic              write_pending_q;
    logic [ADDR_W-1:0] write_addr_q;
    logic [ WIDTH-1:0] write_entry_q;

    // read the next head in the cycle of the advance, so it is ready one cycle later
    assign read_enable = advance && (primed_q || pointer_q == LAST);

    // the write is registered, so the butterfly that produces the entry does not share a
    // cycle with the encoder and the macro setup. An entry is read DEPTH - 1 advances after
    // its write at the earliest, long after the registered write has taken place.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pending_q <= 1'b0;
      end else begin
        write_pending_q <= advance;
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        write_addr_q  <= pointer_q;
        write_entry_q <= write_entry;
      end
    end

    prs_ram_1r1w #(
        .DEPTH (DEPTH),
        .DATA_W(WIDTH)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (write_pending_q),
        .waddr     (write_addr_q),
        .wdata     (write_entry_q),
        .re        (read_enable),
        .raddr     (pointer_next),
        .rdata     (read_data),
        .ecc_corr  (ecc_corr),
        .ecc_uncorr(read_failed),
        .ecc_addr  (ecc_addr),
        .inj_arm   (inj_arm),
        .inj_double(inj_double),
        .inj_done  (inj_done)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= read_enable;
      end
    end

    // the macro output is valid for one cycle only, so the word and its uncorrectable flag are
    // held until the line advances
    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        hold_q <= read_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_failed_q <= 1'b0;
      end else if (read_pending_q) begin
        hold_failed_q <= read_failed;
      end
    end

    assign head_entry  = read_pending_q ? read_data : hold_q;
    assign head_failed = read_pending_q ? read_failed : hold_failed_q;
  end

endmodule
