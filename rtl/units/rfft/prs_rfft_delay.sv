module prs_rfft_delay #(
    parameter  int DEPTH   = 64,
    parameter  int WIDTH   = 40,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ WIDTH-1:0] write_entry,
    input  logic              pop,
    output logic [ WIDTH-1:0] head_entry,
    output logic              head_ready,
    output logic              head_failed,
    output logic              ecc_corr,
    output logic [ADDR_W-1:0] ecc_addr,
    input  logic              inj_arm,
    input  logic              inj_double,
    output logic              inj_done
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [ADDR_W-1:0] write_pointer_q;
  logic [ADDR_W-1:0] read_pointer_q;
  logic [ADDR_W-1:0] read_pointer_next;

  assign read_pointer_next = (read_pointer_q == LAST) ? '0 : read_pointer_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == LAST) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= read_pointer_next;
    end
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [  WIDTH-1:0] entries [DEPTH];
    logic [COUNT_W-1:0] count_q;

    // entries pushed and not yet popped
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        entries[write_pointer_q] <= write_entry;
      end
    end

    assign head_entry  = entries[read_pointer_q];
    assign head_ready  = count_q != '0;
    assign head_failed = 1'b0;
    assign ecc_corr    = 1'b0;
    assign ecc_addr    = '0;
    assign inj_done    = 1'b0;

    // injection targets the first ram instance, which is never a flop line
    logic unused_inj;
    assign unused_inj = inj_arm ^ inj_double;
  end else begin : g_ram
    logic               write_pending_q;
    logic [ ADDR_W-1:0] write_addr_q;
    logic [  WIDTH-1:0] write_entry_q;
    logic [COUNT_W-1:0] stored_q;
    logic               read_enable;
    logic [ ADDR_W-1:0] read_addr;
    logic               read_pending_q;
    logic               held_q;
    logic [  WIDTH-1:0] read_data;
    logic               read_failed;
    logic [  WIDTH-1:0] hold_q;
    logic               hold_failed_q;

    // the write is registered, so the butterfly that produces the entry does not share a
    // cycle with the encoder and the macro setup
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pending_q <= 1'b0;
      end else begin
        write_pending_q <= push;
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        write_addr_q  <= write_pointer_q;
        write_entry_q <= write_entry;
      end
    end

    // Only entries whose write has reached the macro are read, which keeps a read off the
    // address being written in the same cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q <= '0;
      end else if (write_pending_q != pop) begin
        stored_q <= write_pending_q ? stored_q + 1'b1 : stored_q - 1'b1;
      end
    end

    // fetch the next head as the current one leaves, or as soon as it is stored
    assign head_ready  = read_pending_q || held_q;
    assign read_addr   = pop ? read_pointer_next : read_pointer_q;
    assign read_enable = pop ? (stored_q > COUNT_W'(1)) : (!head_ready && stored_q != '0);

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
        .raddr     (read_addr),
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
        held_q         <= 1'b0;
      end else begin
        read_pending_q <= read_enable;
        held_q         <= head_ready && !pop;
      end
    end

    // the macro output is valid for one cycle only, so the word and its uncorrectable flag are
    // held until the head leaves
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
