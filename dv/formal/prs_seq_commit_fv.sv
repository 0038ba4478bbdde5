module prs_seq_commit_fv
  import prs_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
) (
    input logic                                   core_clk,
    input logic                                   core_rst_n,
    input logic                                   start_fire,
    input logic                                   start_take,
    input logic            [        SLOT_W-1:0] start_slot,
    input logic                                   close_valid,
    input logic            [        SLOT_W-1:0] close_slot,
    input logic                                   armed_valid,
    input logic            [        SLOT_W-1:0] armed_slot,
    input logic                                   running_valid,
    input logic            [        SLOT_W-1:0] running_slot,
    input logic                                   eng_req,
    input logic                                   eng_grant,
    input logic                                   eng_rvalid,
    input logic                                   load_valid,
    input logic            [        SLOT_W-1:0] load_slot,
    input logic                                   prof_write,
    input logic            [        SLOT_W-1:0] prof_slot,
    input prs_slot_state_e [     NUM_SLOTS-1:0] slot_state,
    input logic            [NUM_SLOTS-1:0][FRAME_W:0] frame_count,
    input logic                                   engine_busy,
    input logic            [        SLOT_W-1:0] engine_slot
);

  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  logic started_q = 1'b0;

  always_ff @(posedge core_clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!core_rst_n);
    end
  end

  // the shadow ram grants only on request and returns the word a cycle later
  logic grant_last_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      grant_last_q <= 1'b0;
    end else begin
      grant_last_q <= eng_grant;
    end
  end

  // Frames close in frame order. A frame started with no armed and no running slot
  // reads no slot.
  logic [QUEUE_DEPTH-1:0] frame_uses_q;
  logic [QUEUE_DEPTH-1:0][SLOT_W-1:0] frame_slot_q;
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W-1:0] queue_tail_q;
  logic [QUEUE_W:0] queue_count_q;
  logic start_uses;

  assign start_uses = start_take || running_valid;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_uses_q  <= '0;
      frame_slot_q  <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (start_fire) begin
        frame_uses_q[queue_tail_q] <= start_uses;
        frame_slot_q[queue_tail_q] <= start_slot;
        queue_tail_q               <= queue_tail_q + 1'b1;
      end
      if (close_valid) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(start_fire) - (QUEUE_W + 1)'(close_valid);
    end
  end

  always_comb begin
    assume (eng_req || !eng_grant);
    assume (eng_rvalid == grant_last_q);
    assume (!start_fire || queue_count_q < (QUEUE_W + 1)'(QUEUE_DEPTH));
    assume (!start_take || (start_fire && armed_valid && start_slot == armed_slot));
    assume (!start_fire || start_take || !running_valid || start_slot == running_slot);
    assume (!start_fire || start_take || running_valid || start_slot == '0);
    assume (!close_valid || (queue_count_q != '0 && close_slot == frame_slot_q[queue_head_q]));
  end

  // a slot is read by every frame in flight that took it
  function automatic logic slot_read(input logic [SLOT_W-1:0] slot);
    logic found;
    found = 1'b0;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      found |= QUEUE_W'(index - int'(queue_head_q)) < queue_count_q && frame_uses_q[index]
               && frame_slot_q[index] == slot;
    end
    return found || (running_valid && running_slot == slot);
  endfunction

  function automatic logic [QUEUE_W:0] queued(input logic [SLOT_W-1:0] slot);
    logic [QUEUE_W:0] total;
    total = '0;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      total += (QUEUE_W + 1)'(QUEUE_W'(index - int'(queue_head_q)) < queue_count_q
                               && frame_slot_q[index] == slot);
    end
    return total;
  endfunction

  // properties, the slot-state ones carry the induction
  logic [NUM_SLOTS-1:0] count_kept;
  logic [NUM_SLOTS-1:0] unread_unless_active;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      count_kept[slot] = frame_count[slot] == (FRAME_W + 1)'(queued(SLOT_W'(slot)));
      unread_unless_active[slot] = slot_state[slot] == SLOT_ACTIVE || !slot_read(SLOT_W'(slot));
    end
  end

  always_comb begin
    if (started_q && core_rst_n) begin
      a_queue : assert (queue_count_q <= (QUEUE_W + 1)'(QUEUE_DEPTH)
                        && QUEUE_W'(queue_tail_q - queue_head_q) == QUEUE_W'(queue_count_q));
      a_frame_count : assert (&count_kept);
      a_unread_unless_active : assert (&unread_unless_active);
      a_running_active : assert (!running_valid || slot_state[running_slot] == SLOT_ACTIVE);
      a_armed_state : assert (!armed_valid || slot_state[armed_slot] == SLOT_ARMED);
      a_engine_state : assert (!engine_busy || slot_state[engine_slot] inside {SLOT_CHECKING, SLOT_LOADING});
      a_no_table_load_in_use : assert (!load_valid || !slot_read(load_slot));
      a_no_scalar_load_in_use : assert (!prof_write || !slot_read(prof_slot));
    end
  end

endmodule

bind prs_seq_commit prs_seq_commit_fv u_commit_fv (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .start_fire   (start_fire),
    .start_take   (start_take),
    .start_slot   (start_slot),
    .close_valid  (close_valid),
    .close_slot   (close_slot),
    .armed_valid  (armed_valid),
    .armed_slot   (armed_slot),
    .running_valid(running_valid),
    .running_slot (running_slot),
    .eng_req      (eng_req),
    .eng_grant    (eng_grant),
    .eng_rvalid   (eng_rvalid),
    .load_valid   (load_valid),
    .load_slot    (load_cfg.slot),
    .prof_write   (check_pass),
    .prof_slot    (cmt_q.slot),
    .slot_state   (state_q),
    .frame_count  (flight),
    .engine_busy  (phase_q != PH_IDLE),
    .engine_slot  (cmt_q.slot)
);
