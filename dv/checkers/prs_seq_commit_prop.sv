/* verilator lint_off SYNCASYNCNET */
module prs_seq_commit_prop
  import prs_pkg::*;
(
    input logic              core_clk,
    input logic              core_rst_n,
    input logic              start_fire,
    input logic              start_take,
    input logic [SLOT_W-1:0] start_slot,
    input logic              close_valid,
    input logic              running_valid,
    input logic [SLOT_W-1:0] running_slot,
    input logic              load_valid,
    input logic [SLOT_W-1:0] load_slot,
    input logic              prof_write,
    input logic [SLOT_W-1:0] prof_slot
);

  localparam int QUEUE_W = 6;

  // Frames close in frame order. A frame started with no armed and no running slot
  // reads no slot.
  logic [2**QUEUE_W-1:0] frame_uses_q;
  logic [2**QUEUE_W-1:0][SLOT_W-1:0] frame_slot_q;
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W-1:0] queue_tail_q;
  logic [NUM_SLOTS-1:0][QUEUE_W:0] reading_q;
  logic start_uses;
  logic close_uses;
  logic [SLOT_W-1:0] close_slot;

  assign start_uses = start_take || running_valid;
  assign close_uses = frame_uses_q[queue_head_q];
  assign close_slot = frame_slot_q[queue_head_q];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_uses_q <= '0;
      frame_slot_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      reading_q    <= '0;
    end else begin
      if (start_fire) begin
        frame_uses_q[queue_tail_q] <= start_uses;
        frame_slot_q[queue_tail_q] <= start_slot;
        queue_tail_q               <= queue_tail_q + 1'b1;
      end
      if (close_valid) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        reading_q[slot] <= reading_q[slot]
            + (QUEUE_W + 1)'(start_fire && start_uses && start_slot == SLOT_W'(slot))
            - (QUEUE_W + 1)'(close_valid && close_uses && close_slot == SLOT_W'(slot));
      end
    end
  end

  a_no_table_load_in_use :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      load_valid |-> reading_q[load_slot] == '0 && !(running_valid && running_slot == load_slot));

  a_no_scalar_load_in_use :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      prof_write |-> reading_q[prof_slot] == '0 && !(running_valid && running_slot == prof_slot));

endmodule
