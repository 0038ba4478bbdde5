module prs_rfft_stage #(
    parameter  int SLOT  = 1,
    parameter  int IN_W  = 16,
    parameter  int PEERS = 3,
    localparam int OUT_W = IN_W + 1,
    localparam int DEPTH = 1 << (12 - SLOT)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic                         in_start,
    input  logic                         in_poison,
    input  logic        [      1:0]      in_size,
    input  logic signed [ IN_W-1:0]      in_i,
    input  logic signed [ IN_W-1:0]      in_q,
    output logic                         out_valid_q,
    output logic                         out_start_q,
    output logic                         out_poison_q,
    output logic        [      1:0]      out_size_q,
    output logic signed [OUT_W-1:0]      out_i_q,
    output logic signed [OUT_W-1:0]      out_q_q,
    output logic                         ecc_corr,
    output logic                         ecc_uncorr_sample,
    output logic                         ecc_uncorr_idle,
    output logic        [     15:0]      ecc_addr,
    // head control of this line and of the same line in the other pipelines, next one first
    output logic                         own_failed,
    output logic                         own_valid,
    output logic                         own_start,
    output logic        [      1:0]      own_size,
    input  logic        [PEERS-1:0]      peer_failed,
    input  logic        [PEERS-1:0]      peer_valid,
    input  logic        [PEERS-1:0]      peer_start,
    input  logic        [PEERS-1:0][1:0] peer_size,
    input  logic                         inj_arm,
    input  logic                         inj_double,
    output logic                         inj_done
);

  localparam int POS_W = 13;
  localparam int HALF_BIT = 12 - SLOT;
  localparam int ENTRY_W = 5 + 2 * OUT_W;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // valid sits in bit 0 beside the data, so an injected double-bit error (code bits 0 and 1) upsets
  // a control bit and a data bit
  typedef struct packed {
    logic                    start;
    logic                    poison;
    logic [1:0]              size;
    logic signed [OUT_W-1:0] q;
    logic signed [OUT_W-1:0] i;
    logic                    valid;
  } entry_t;

  logic        [  POS_W-1:0] pos_q;
  logic        [  POS_W-1:0] pos;
  logic        [        3:0] log2_size;
  logic                      used;
  logic                      second_of_pair;
  logic                      second_half;
  logic                      rotate;
  logic                      combine;
  entry_t                    head;
  entry_t                    head_raw;
  logic                      head_ready;
  logic                      push_waiting;
  logic                      push_ready;
  logic                      cut;
  logic                      pop_free;
  logic                      pop;
  logic        [COUNT_W-1:0] total_q;
  logic        [COUNT_W-1:0] ahead_q;
  logic        [COUNT_W-1:0] waiting_q;
  logic                      waiting_done;
  logic                      head_failed;
  logic                      head_poison;
  logic                      head_sample;
  entry_t                    write_entry;
  logic        [ENTRY_W-1:0] head_bits;
  logic signed [  OUT_W-1:0] operand_i;
  logic signed [  OUT_W-1:0] operand_q;
  logic signed [  OUT_W-1:0] sum_i;
  logic signed [  OUT_W-1:0] sum_q;
  logic signed [  OUT_W-1:0] diff_i;
  logic signed [  OUT_W-1:0] diff_q;
  logic        [ ADDR_W-1:0] line_ecc_addr;

  // position of the incoming sample in its block, channels interleaved
  assign pos = in_start ? '0 : pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if (in_valid) begin
      pos_q <= pos + 1'b1;
    end
  end

  // role of this slot for the size of the incoming sample
  assign log2_size      = 4'd7 + {2'b00, in_size};
  assign used           = (SLOT > 10 - int'(log2_size));
  assign second_of_pair = used && (((SLOT + int'(log2_size)) % 2) == 0);
  assign second_half    = pos[HALF_BIT];
  assign combine        = in_valid && used && second_half;

  if (SLOT == 1) begin : g_no_rotate
    logic unused_pair;
    assign unused_pair = second_of_pair;
    assign rotate = 1'b0;
  end else begin : g_rotate
    assign rotate = second_of_pair && (pos[HALF_BIT+1:HALF_BIT] == 2'b11);
  end

  // multiply by -j ahead of the second butterfly of a pair
  assign operand_i = rotate ? OUT_W'(in_q) : OUT_W'(in_i);
  assign operand_q = rotate ? -OUT_W'(in_i) : OUT_W'(in_q);

  // The pipelines move in step and store the same control bits, so a word that failed its
  // check takes valid, start and size from the first other pipeline whose word passed, and the
  // chirp keeps its shape.
  always_comb begin
    head = head_raw;
    if (head_failed) begin
      for (int peer = PEERS - 1; peer >= 0; peer--) begin
        if (!peer_failed[peer]) begin
          head.valid = peer_valid[peer];
          head.start = peer_start[peer];
          head.size  = peer_size[peer];
        end
      end
    end
  end

  assign own_failed = head_failed;
  assign own_valid = head_raw.valid;
  assign own_start = head_raw.start;
  assign own_size = head_raw.size;

  assign sum_i = head.i + operand_i;
  assign sum_q = head.q + operand_q;
  assign diff_i = head.i - operand_i;
  assign diff_q = head.q - operand_q;

  always_comb begin
    write_entry.valid  = in_valid && !(used && !second_half);
    write_entry.start  = in_valid && !used && in_start;
    write_entry.poison = in_valid && in_poison;
    write_entry.size   = in_size;
    write_entry.i      = OUT_W'(in_i);
    write_entry.q      = OUT_W'(in_q);
    if (combine) begin
      write_entry.valid  = 1'b1;
      write_entry.start  = 1'b0;
      write_entry.poison = head_poison || in_poison;
      write_entry.i      = diff_i;
      write_entry.q      = diff_q;
    end
  end

  // The line is a queue of three runs: entries free to leave, first halves waiting for their
  // pair, and the differences of the block being paired. Free entries leave on any cycle, so
  // finished chirps drain while a later chirp is still open behind them.
  assign push_waiting = in_valid && used && !second_half;
  assign push_ready = in_valid && !push_waiting;
  assign pop_free = !combine && (ahead_q != '0 || cut) && head_ready;
  assign pop = combine || pop_free;

  // A new chirp frees the first halves of a chirp that was cut short. The head leaves in the
  // same cycle, because a line cut in its second half is full when the new sample arrives.
  assign cut = in_valid && in_start && waiting_q != '0;
  assign waiting_done = !push_waiting && (waiting_q == '0 || (waiting_q == COUNT_W'(1) && combine));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (in_valid != pop) begin
      total_q <= in_valid ? total_q + 1'b1 : total_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (cut) begin
      waiting_q <= COUNT_W'(push_waiting);
    end else if (combine) begin
      waiting_q <= waiting_q - 1'b1;
    end else if (push_waiting) begin
      waiting_q <= waiting_q + 1'b1;
    end
  end

  // with no first half left in the line, every entry in it is free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (cut || waiting_done) begin
      if (push_ready && !pop) begin
        ahead_q <= total_q + 1'b1;
      end else if (pop && !push_ready) begin
        ahead_q <= total_q - 1'b1;
      end else begin
        ahead_q <= total_q;
      end
    end else if (pop_free) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  prs_rfft_delay #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (in_valid),
      .write_entry(write_entry),
      .pop        (pop),
      .head_entry (head_bits),
      .head_ready (head_ready),
      .head_failed(head_failed),
      .ecc_corr   (ecc_corr),
      .ecc_addr   (line_ecc_addr),
      .inj_arm    (inj_arm),
      .inj_double (inj_double),
      .inj_done   (inj_done)
  );

  assign head_raw          = entry_t'(head_bits);
  assign ecc_addr          = 16'(line_ecc_addr);

  // an uncorrectable word poisons the samples it feeds, and a word that feeds no sample is reported
  // on its own
  assign head_poison       = head.poison || head_failed;
  assign head_sample       = combine || head.valid;
  assign ecc_uncorr_sample = pop && head_failed && head_sample;
  assign ecc_uncorr_idle   = pop && head_failed && !head_sample;

  // sum of a pair, or the entry leaving the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_start_q  <= 1'b0;
      out_poison_q <= 1'b0;
      out_size_q   <= '0;
    end else if (combine) begin
      out_valid_q  <= 1'b1;
      out_start_q  <= (pos == POS_W'(DEPTH));
      out_poison_q <= head_poison || in_poison;
      out_size_q   <= in_size;
    end else if (pop_free) begin
      out_valid_q  <= head.valid;
      out_start_q  <= head.start && head.valid;
      out_poison_q <= head_poison && head.valid;
      out_size_q   <= head.size;
    end else begin
      out_valid_q  <= 1'b0;
      out_start_q  <= 1'b0;
      out_poison_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_i_q <= combine ? sum_i : head.i;
      out_q_q <= combine ? sum_q : head.q;
    end
  end

endmodule
