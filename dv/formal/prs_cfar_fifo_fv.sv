module prs_cfar_fifo_fv #(
    parameter  int DEPTH  = 4,
    parameter  int WIDTH  = 3,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CODE_W = WIDTH + $clog2(WIDTH + $clog2(WIDTH) + 1) + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push,
    input logic [ WIDTH-1:0]            push_data,
    input logic                         push_first,
    input logic                         frames_full,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic [ WIDTH-1:0]            out_data,
    input logic [   PTR_W:0]            count,
    input logic                         ecc_corr,
    input logic                         ecc_uncorr,
    input logic                         inj_arm,
    input logic [   PTR_W:0]            write_ptr,
    input logic [   PTR_W:0]            read_ptr,
    input logic                         ram_data_valid,
    input logic [       1:0]            stage_count,
    input logic                         stage_head,
    input logic                         stage_tail,
    input logic [       1:0]            stage_failed,
    input logic [       1:0][WIDTH-1:0] stage,
    input logic                         ram_read_valid,
    input logic [CODE_W-1:0]            ram_read_code,
    input logic [CODE_W-1:0]            ram_memory    [DEPTH]
);

  localparam int COUNT_W = PTR_W + 3;

  // reset first, and a watched index picked by the solver
  logic started_q = 1'b0;
  logic [COUNT_W-1:0] watch_index;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    watch_index <= watch_index;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (!inj_arm);
  end

  // prs_cfar pushes only below the full mark, which the policy proof shows
  always_comb begin
    assume (!push || count < (PTR_W + 1)'(DEPTH));
    assume (!push_first || !frames_full);
  end

  // reference counts and the watched entry
  logic [COUNT_W-1:0] pushed_q;
  logic [COUNT_W-1:0] popped_q;
  logic [COUNT_W-1:0] held;
  logic               watch_written_q;
  logic [  WIDTH-1:0] watch_data_q;

  assign held = pushed_q - popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q        <= '0;
      popped_q        <= '0;
      watch_written_q <= 1'b0;
      watch_data_q    <= '0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        popped_q <= popped_q + 1'b1;
      end
      if (push && pushed_q == watch_index) begin
        watch_written_q <= 1'b1;
        watch_data_q    <= push_data;
      end
    end
  end

  // properties
  always_comb begin
    if (started_q && rst_n) begin
      a_held_bound : assert (held <= COUNT_W'(DEPTH));
      a_count : assert (COUNT_W'(count) == held);
      a_no_read_empty : assert (!out_valid || held != '0);
      a_order :
      assert (!out_valid || popped_q != watch_index || (watch_written_q && out_data == watch_data_q));
      a_no_ecc_event : assert (!ecc_corr && !ecc_uncorr);
    end
  end

  // data of every entry in the ram, kept until the entry leaves the output stage
  logic [DEPTH-1:0][WIDTH-1:0] entry_q;

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr[PTR_W-1:0]] <= push_data;
    end
  end

  // ecc state of the stored words and of the word read
  logic [DEPTH-1:0][WIDTH-1:0] word_data;
  logic [DEPTH-1:0]            word_clean;
  logic [WIDTH-1:0]            read_code_data;
  logic                        read_code_corrected;
  logic                        read_code_uncorrectable;

  for (genvar index = 0; index < DEPTH; index++) begin : g_word
    logic corrected;
    logic uncorrectable;

    prs_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .code_in      (ram_memory[index]),
        .data_out     (word_data[index]),
        .corrected    (corrected),
        .uncorrectable(uncorrectable)
    );

    assign word_clean[index] = !corrected && !uncorrectable;
  end

  prs_secded_dec #(
      .DATA_W(WIDTH)
  ) u_read_dec (
      .code_in      (ram_read_code),
      .data_out     (read_code_data),
      .corrected    (read_code_corrected),
      .uncorrectable(read_code_uncorrectable)
  );

  logic [PTR_W:0] stored;
  logic [PTR_W:0] in_flight;
  logic [PTR_W:0] entry_pointer;
  logic           words_kept;
  logic           stage_matches;
  logic [PTR_W:0] read_pointer;

  always_comb begin
    stored = write_ptr - read_ptr;
    in_flight = (PTR_W + 1)'(stage_count) + (PTR_W + 1)'(ram_data_valid);
    read_pointer = read_ptr - 1'b1;

    words_kept = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      entry_pointer = read_ptr + (PTR_W + 1)'(j);
      if ((PTR_W + 1)'(j) < stored) begin
        words_kept &= word_clean[entry_pointer[PTR_W-1:0]] &&
            word_data[entry_pointer[PTR_W-1:0]] == entry_q[entry_pointer[PTR_W-1:0]];
      end
    end

    // output stage entries in order
    stage_matches = 1'b1;
    for (int j = 0; j < 2; j++) begin
      entry_pointer = read_ptr - in_flight + (PTR_W + 1)'(j);
      if (2'(j) < stage_count) begin
        stage_matches &= stage[stage_head^1'(j)] == entry_q[entry_pointer[PTR_W-1:0]] &&
            !stage_failed[stage_head^1'(j)];
      end
    end
  end

  // invariants that close the induction
  always_comb begin
    if (started_q && rst_n) begin
      i_fill :
      assert (count == stored + in_flight && in_flight <= (PTR_W + 1)'(2) &&
          stored <= (PTR_W + 1)'(DEPTH) && stage_tail == (stage_head ^ stage_count[0]) &&
          ram_read_valid == ram_data_valid);
      i_pointers : assert (pushed_q[PTR_W:0] == write_ptr);
      i_words : assert (words_kept);
      i_read :
      assert (!ram_data_valid || (!read_code_corrected && !read_code_uncorrectable &&
          read_code_data == entry_q[read_pointer[PTR_W-1:0]]));
      i_stage : assert (stage_matches);
      i_watch :
      assert ((watch_index - popped_q) >= held || (watch_written_q &&
          entry_q[watch_index[PTR_W-1:0]] == watch_data_q));
    end
  end

endmodule

bind prs_cfar_fifo prs_cfar_fifo_fv #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_fv (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .push_data     (push_data),
    .push_first    (push_first),
    .frames_full   (frames_full),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_data      (out_data),
    .count         (count),
    .ecc_corr      (ecc_corr),
    .ecc_uncorr    (ecc_uncorr),
    .inj_arm       (inj_arm),
    .write_ptr     (write_ptr_q),
    .read_ptr      (read_ptr_q),
    .ram_data_valid(ram_data_valid_q),
    .stage_count   (stage_count_q),
    .stage_head    (stage_head_q),
    .stage_tail    (stage_tail_q),
    .stage_failed  (stage_failed_q),
    .stage         (stage_q),
    .ram_read_valid(u_ram.read_valid_q),
    .ram_read_code (u_ram.read_code),
    .ram_memory    (u_ram.g_flop.u_core.memory)
);
