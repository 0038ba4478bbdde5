module prs_cfar_slice
  import prs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    in_valid,
    output logic    in_ready,
    input  prs_rd_t in_data,

    output logic    out_valid,
    input  logic    out_ready,
    output prs_rd_t out_data
);

  // a beat that arrives while the output is held waits in the skid register, so the ready at
  // the input comes from a flop and a beat can still pass every cycle
  logic    main_valid_q;
  prs_rd_t main_q;
  logic    skid_valid_q;
  prs_rd_t skid_q;
  logic    main_load;
  logic    in_fire;

  assign in_ready  = !skid_valid_q;
  assign in_fire   = in_valid && in_ready;
  assign main_load = !main_valid_q || out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q <= skid_valid_q || in_fire;
      skid_valid_q <= 1'b0;
    end else if (in_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load && (skid_valid_q || in_fire)) begin
      main_q <= skid_valid_q ? skid_q : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!main_load && in_fire) begin
      skid_q <= in_data;
    end
  end

  assign out_valid = main_valid_q;
  assign out_data  = main_q;

endmodule
