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
    output logic [ADDR_W-1:0] head_addr,
    output logic              ecc_corr,
    output logic              ecc_read,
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

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [  WIDTH-1:0] entries [DEPTH];
    logic [COUNT_W-1:0] count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pointer_q <= '0;
      end else if (pop) begin
        read_pointer_q <= read_pointer_next;
      end
    end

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
    assign head_addr   = '0;
    assign ecc_corr    = 1'b0;
    assign ecc_read    = 1'b0;
    assign ecc_addr    = '0;
    assign inj_done    = 1'b0;

    // injection targets the first ram instance, which is never a flop line
    logic unused_inj;
    assign unused_inj = inj_arm ^ inj_double;
  end else begin : g_ram
    localparam int BUFFERED = 2;

    logic                write_pending_q;
    logic [  ADDR_W-1:0] write_addr_q;
    logic [   WIDTH-1:0] write_entry_q;
    logic [ COUNT_W-1:0] stored_q;
    logic                fetch;
    logic                fetch_pending_q;
    logic [   WIDTH-1:0] read_data;
    logic                read_failed;
    logic [   WIDTH-1:0] buffer_q        [BUFFERED];
    logic [BUFFERED-1:0] buffer_failed_q;
    logic                buffer_write_q;
    logic                buffer_read_q;
    logic [         1:0] buffered_q;
    logic [         1:0] occupancy;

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

    // Only entries whose write has reached the macro are fetched, which keeps a read off the
    // address being written in the same cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q <= '0;
      end else if (write_pending_q != fetch) begin
        stored_q <= write_pending_q ? stored_q + 1'b1 : stored_q - 1'b1;
      end
    end

    // fetch up to two entries ahead of the head, one more as the head leaves
    assign occupancy = buffered_q + 2'(fetch_pending_q);
    assign fetch = stored_q != '0 && (occupancy != 2'(BUFFERED) || pop);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pointer_q <= '0;
      end else if (fetch) begin
        read_pointer_q <= read_pointer_next;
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
        .re        (fetch),
        .raddr     (read_pointer_q),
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
        fetch_pending_q <= 1'b0;
      end else begin
        fetch_pending_q <= fetch;
      end
    end

    // The decoded word and its uncorrectable flag go straight into a buffer register, so that the
    // decoder has its cycle to itself and the butterfly starts from a flop.
    always_ff @(posedge clk) begin
      for (int index = 0; index < BUFFERED; index++) begin
        if (fetch_pending_q && buffer_write_q == 1'(index)) begin
          buffer_q[index] <= read_data;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_failed_q <= '0;
      end else begin
        for (int index = 0; index < BUFFERED; index++) begin
          if (fetch_pending_q && buffer_write_q == 1'(index)) begin
            buffer_failed_q[index] <= read_failed;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_write_q <= 1'b0;
        buffer_read_q  <= 1'b0;
        buffered_q     <= '0;
      end else begin
        if (fetch_pending_q) begin
          buffer_write_q <= !buffer_write_q;
        end
        if (pop) begin
          buffer_read_q <= !buffer_read_q;
        end
        if (fetch_pending_q != pop) begin
          buffered_q <= fetch_pending_q ? buffered_q + 1'b1 : buffered_q - 1'b1;
        end
      end
    end

    assign head_ready  = buffered_q != '0;
    assign head_entry  = buffer_q[buffer_read_q];
    assign head_failed = buffer_failed_q[buffer_read_q];
    assign head_addr   = read_pointer_q - ADDR_W'(occupancy);
    assign ecc_read    = fetch_pending_q;
  end

endmodule
