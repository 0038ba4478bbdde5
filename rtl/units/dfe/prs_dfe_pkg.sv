package prs_dfe_pkg;

  import prs_pkg::*;
  import prs_dfe_coef_pkg::*;

  // look-ahead ring: 7 instants of 4 channels ahead of the sample being emitted
  localparam int LOOK_DEPTH = 32;
  localparam int LOOK_IDX_W = 5;
  localparam int LOOK_PTR_W = LOOK_IDX_W + 1;
  localparam int LOOKAHEAD = 7;
  localparam int LOOKAHEAD_ITEMS = LOOKAHEAD * NUM_LANES;

  localparam int STATS_W = 24;

  // one filter term per nonzero symmetric pair or centre tap
  function automatic int hh_terms();
    int count = 0;
    for (int k = 0; k < (HH_TAPS + 1) / 2; k++) begin
      if (HH_COEF[k] != 0) count++;
    end
    return count;
  endfunction

  function automatic int hp_terms();
    int count = 0;
    for (int k = 0; k < (HP_TAPS + 1) / 2; k++) begin
      if (HP_COEF[k] != 0) count++;
    end
    return count;
  endfunction

  // filter latency: line, pre-add, products, adder tree, rounding
  localparam int HH_LATENCY = 4 + $clog2(hh_terms());
  localparam int HP_LATENCY = 4 + $clog2(hp_terms());

  // pipeline stages after the emission decision
  localparam int ST_BLANK = 1;
  localparam int ST_SCALE = 2;
  localparam int ST_DC_READ = 3;
  localparam int ST_DC_OUT = 4;
  localparam int ST_DC_WRITE = 5;
  localparam int ST_IQ_SUM = 6;
  localparam int ST_IQ_ROUND = 7;
  localparam int ST_HH_IN = 8;
  localparam int ST_HP_IN = ST_HH_IN + HH_LATENCY;
  localparam int ST_LAST = ST_HP_IN + HP_LATENCY;

  typedef struct packed {
    logic              valid;
    logic              sof;
    logic [1:0]        chan;
    logic              first;
    logic [1:0]        instant;
    logic              early;
    logic              last;
    prs_dec_e          dec;
    logic [3:0]        dc_shift;
    logic [3:0]        blank_len;
    logic [SLOT_W-1:0] slot;
  } dfe_step_t;

  typedef struct packed {
    logic        valid;
    prs_kind_e   kind;
    prs_tag_t    tag;
    prs_fstat_e  status;
    prs_reason_e reason;
    logic        half;
  } dfe_marker_t;

endpackage
