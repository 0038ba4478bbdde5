/* verilator lint_off SYNCASYNCNET */
module prs_seq_close_prop
  import prs_pkg::*;
#(
    parameter int TABLE_DEPTH = 16,
    parameter int ENTRY_BITS  = 64
) (
    input logic                              core_clk,
    input logic                              core_rst_n,
    input logic                              post_seq_close_valid,
    // only the frame number of a close is compared
    /* verilator lint_off UNUSEDSIGNAL */
    input prs_close_t                        post_seq_close,
    input logic [TABLE_DEPTH*ENTRY_BITS-1:0] entry_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           TABLE_DEPTH-1:0] entry_live
);

  logic close_in_table;

  always_comb begin
    close_in_table = 1'b0;
    for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
      if (entry_live[entry]
          && entry_bits[entry*ENTRY_BITS+ENTRY_BITS-1-:FRAME_W] == post_seq_close.tag.frame) begin
        close_in_table = 1'b1;
      end
    end
  end

  // The formal proof of the cube halves assumes that prs_post closes a frame only after its job
  // has left the frame table. The unit testbench closes frames at will, so only the top level
  // binds this.
  a_close_after_job :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      post_seq_close_valid |-> !close_in_table);

endmodule
