package prs_cfar_pkg;

  import prs_pkg::*;

  localparam int unsigned BAND_MAX = 16;
  localparam int unsigned BAND_W = 4;

  // detection inside prs_cfar, before the fifo
  typedef struct packed {
    logic [RANGE_W-1:0] range_bin;
    logic [DOP_W-1:0]   dop_bin;
    logic [BAND_W-1:0]  band_shift;
    logic [31:0]        power;
    logic [31:0]        noise;
    logic [31:0]        range_lo;
    logic [31:0]        range_hi;
    logic [31:0]        dop_lo;
    logic [31:0]        dop_hi;
  } prs_cfar_hit_t;

endpackage
