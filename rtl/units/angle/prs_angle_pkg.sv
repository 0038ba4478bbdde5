package prs_angle_pkg;
  import prs_pkg::*;

  localparam int unsigned ANGLE_LANES = 32;
  localparam int unsigned ANGLE_LANE_W = $clog2(ANGLE_LANES);
  localparam int unsigned ANGLE_TOKENS = 4;
  localparam int unsigned ANGLE_TOKEN_W = $clog2(ANGLE_TOKENS);
  localparam int unsigned ANGLE_OUT_DEPTH = 3;

  // vector word: eight channels, two words per transmitter
  localparam int unsigned ANGLE_WORD_W = 5;
  localparam int unsigned ANGLE_VEC_ADDR_W = 1 + ANGLE_WORD_W;

  // ordered tokens between the input and the output side
  typedef enum logic [1:0] {
    TOKEN_SOF,
    TOKEN_EOF,
    TOKEN_BATCH
  } prs_angle_token_e;

  typedef struct packed {
    prs_angle_token_e kind;
    logic             aborted;
    prs_reason_e      reason;
    prs_det_t         det;
  } prs_angle_token_t;

  // detection fields kept for the output
  typedef struct packed {
    logic [RANGE_W-1:0] range_bin;
    logic [DOP_W-1:0]   dop_bin;
    logic [3:0]         band_shift;
    logic [31:0]        power;
    logic [31:0]        noise;
    logic [31:0]        range_lo;
    logic [31:0]        range_hi;
    logic [31:0]        dop_lo;
    logic [31:0]        dop_hi;
  } prs_angle_desc_t;

  // abort of a frame in work: its half marked aborted, or a local steering-matrix crc failure
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic half_aborted(input prs_half_t half, input logic [FRAME_W-1:0] frame);
    return half.owned && half.aborted && (half.frame == frame);
  endfunction

  function automatic logic abort_hit(input prs_half_t [NUM_HALVES-1:0] halves,
                                     input prs_abort_t local_abort,
                                     input logic [FRAME_W-1:0] frame);
    return half_aborted(halves[0], frame) || half_aborted(halves[1], frame) ||
        (local_abort.valid && (local_abort.frame == frame));
  endfunction

  function automatic prs_reason_e abort_reason(input prs_half_t [NUM_HALVES-1:0] halves,
                                               input prs_abort_t local_abort,
                                               input logic [FRAME_W-1:0] frame);
    return half_aborted(halves[0], frame) ? halves[0].reason :
        half_aborted(halves[1], frame) ? halves[1].reason : local_abort.reason;
  endfunction

  // a frame about to start is lost when its half is aborted or owned by another frame
  function automatic logic half_lost(input prs_half_t half, input logic [FRAME_W-1:0] frame);
    return !half.owned || half.aborted || (half.frame != frame);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
