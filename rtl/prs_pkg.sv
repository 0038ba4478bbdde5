package prs_pkg;

  // block sizes
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned MAX_TX = 12;

  localparam int unsigned SLOT_W = 2;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned EXP_W = 4;

  localparam int unsigned RANGE_LOG2_MIN = 7;
  localparam int unsigned RANGE_LOG2_MAX = 10;
  localparam int unsigned RANGE_W = RANGE_LOG2_MAX;
  localparam int unsigned DOP_LOG2_MIN = 5;
  localparam int unsigned DOP_LOG2_MAX = 9;
  localparam int unsigned DOP_MAX = 1 << DOP_LOG2_MAX;
  localparam int unsigned DOP_W = DOP_LOG2_MAX;
  localparam int unsigned CHIRP_W = 13;
  localparam int unsigned LOOP_W = 10;
  localparam int unsigned VCH_W = 8;
  localparam int unsigned BEAM_MAX = 256;
  localparam int unsigned BEAM_W = 9;
  localparam int unsigned DET_MAX = 1024;
  localparam int unsigned DET_W = 11;

  // ingress stream
  localparam int unsigned AXIS_DATA_W = 256;
  localparam int unsigned AXIS_USER_W = 4;
  localparam int unsigned TUSER_FRAME_START = 0;
  localparam int unsigned TUSER_CHIRP_START = 1;
  localparam int unsigned TUSER_CHIRP_END = 2;
  localparam int unsigned TUSER_GROUP = 3;

  // axi master
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned AXI_LEN_W = 4;
  localparam int unsigned AXI_BURST_MAX = 16;
  localparam int unsigned BUF_OFFSET_W = 16;
  localparam int unsigned BURST_ID_W = 8;
  localparam int unsigned STEER_BUF_BEATS = 128;
  localparam int unsigned STEER_BUF_ADDR_W = $clog2(STEER_BUF_BEATS);

  // axi requesters
  localparam int unsigned RD_PORTS = 4;
  localparam int unsigned RD_PORT_DFFT = 0;
  localparam int unsigned RD_PORT_GATHER = 1;
  localparam int unsigned RD_PORT_STEER = 2;
  localparam int unsigned RD_PORT_SEQ = 3;
  localparam int unsigned WR_PORTS = 3;
  localparam int unsigned WR_PORT_CUBE = 0;
  localparam int unsigned WR_PORT_DFFT = 1;
  localparam int unsigned WR_PORT_POST = 2;

  // apb and shadow image
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned IMAGE_WORDS = 2048;
  localparam int unsigned IMAGE_ADDR_W = 11;

  // slot image regions (word offsets)
  localparam int unsigned IMG_RWIN = 64;
  localparam int unsigned IMG_RWIN_WORDS = 512;
  localparam int unsigned IMG_DWIN = 576;
  localparam int unsigned IMG_DWIN_WORDS = 256;
  localparam int unsigned IMG_CAL = 832;
  localparam int unsigned IMG_CAL_WORDS = 192;
  localparam int unsigned IMG_IQ = 1024;
  localparam int unsigned IMG_IQ_WORDS = 16;
  localparam int unsigned IMG_BAND = 1040;
  localparam int unsigned IMG_BAND_WORDS = 16;

  // ring and records
  localparam int unsigned RING_IDX_W = 20;
  localparam int unsigned RING_MIN_RECORDS = 64;
  localparam logic [7:0] REC_TYPE_FRAME = 8'hF1;
  localparam logic [7:0] REC_TYPE_DET = 8'hD1;

  // tag carried by every sample, transfer and memory request
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [FRAME_W-1:0] frame;
  } prs_tag_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } prs_cplx_t;

  typedef enum logic [1:0] {
    FST_GOOD      = 2'd0,
    FST_ABORTED   = 2'd1,
    FST_TRUNCATED = 2'd2,
    FST_DROPPED   = 2'd3
  } prs_fstat_e;

  typedef enum logic [4:0] {
    RSN_NONE           = 5'd0,
    RSN_GROUP_ORDER    = 5'd1,
    RSN_CHIRP_START    = 5'd2,
    RSN_CHIRP_END      = 5'd3,
    RSN_SAMPLE_COUNT   = 5'd4,
    RSN_CHIRP_COUNT    = 5'd5,
    RSN_FRAME_START    = 5'd6,
    RSN_CHIRP_TIMEOUT  = 5'd7,
    RSN_CAPTURE_OVR    = 5'd8,
    RSN_NO_HALF        = 5'd9,
    RSN_NO_SLOT        = 5'd10,
    RSN_ECC_DATA       = 5'd11,
    RSN_ECC_TABLE      = 5'd12,
    RSN_AXI_RESP       = 5'd13,
    RSN_STEER_CRC      = 5'd14,
    RSN_WATCHDOG       = 5'd15,
    RSN_INGRESS_RESET  = 5'd16,
    RSN_COMMIT_CRC     = 5'd17,
    RSN_COMMIT_RANGE   = 5'd18,
    RSN_COMMIT_FOOT    = 5'd19,
    RSN_COMMIT_BUSY    = 5'd20,
    RSN_COMMIT_PENDING = 5'd21,
    RSN_COMMIT_STEER   = 5'd22,
    RSN_COMMIT_FRAME   = 5'd23,
    RSN_COMMIT_ECC     = 5'd24,
    RSN_DET_FIFO       = 5'd25,
    RSN_DET_MAX        = 5'd26,
    RSN_RING_FULL      = 5'd27,
    RSN_RING_NORECORD  = 5'd28,
    RSN_APB_BUSY_SLOT  = 5'd29,
    RSN_ECC_CORR       = 5'd30
  } prs_reason_e;

  typedef enum logic [1:0] {
    DEC_1 = 2'd0,
    DEC_2 = 2'd1,
    DEC_4 = 2'd2
  } prs_dec_e;

  typedef enum logic {
    MIMO_TDM = 1'b0,
    MIMO_DDM = 1'b1
  } prs_mimo_e;

  typedef enum logic [1:0] {
    CFAR_CA = 2'd0,
    CFAR_GO = 2'd1,
    CFAR_SO = 2'd2,
    CFAR_OS = 2'd3
  } prs_cfar_mode_e;

  typedef enum logic [1:0] {
    COMB_MAX = 2'd0,
    COMB_MIN = 2'd1,
    COMB_MEAN = 2'd2,
    COMB_RANGE_ONLY = 2'd3
  } prs_comb_e;

  typedef enum logic {
    POLICY_STALL = 1'b0,
    POLICY_DROP  = 1'b1
  } prs_policy_e;

  // scalar parameters of one slot, decoded from image words 0..31
  typedef struct packed {
    // capture
    logic [3:0]            range_log2;
    prs_dec_e              dec;
    prs_mimo_e             mimo;
    logic [3:0]            n_tx;
    logic [LOOP_W-1:0]     loops;
    logic [CHIRP_W-1:0]    chirps;
    logic [3:0]            dc_shift;
    logic [15:0]           blank_thresh;
    logic [3:0]            blank_len;
    logic [23:0]           chirp_timeout;
    // doppler
    logic [3:0]            dop_log2;
    logic [3:0]            dop_shift;
    logic [8:0]            vch;
    logic [2:0]            bands_log2;
    // cfar
    prs_cfar_mode_e        cfar_mode;
    prs_comb_e             cfar_comb;
    logic [2:0]            rg_guard;
    logic [1:0]            rg_train_log2;
    logic [2:0]            dp_guard;
    logic [2:0]            dp_train_log2;
    logic [3:0]            os_k_range;
    logic [4:0]            os_k_dop;
    logic [15:0]           alpha;
    logic [3:0]            int_shift;
    prs_policy_e           policy;
    logic [DET_W-1:0]      max_dets;
    // angle
    logic [BEAM_W-1:0]     n_az;
    logic [BEAM_W-1:0]     n_el;
    logic [BEAM_W-1:0]     beams;
    logic [3:0]            beam_shift;
    logic [AXI_ADDR_W-1:0] steer_base;
    logic [31:0]           steer_crc;
    // watchdog
    logic [31:0]           frame_watchdog;
  } prs_prof_t;

  // capture path: one vector of four lanes, lane p carries receiver 4*chan + p
  typedef enum logic [1:0] {
    KIND_DATA = 2'd0,
    KIND_SOF  = 2'd1,
    KIND_EOF  = 2'd2
  } prs_kind_e;

  typedef struct packed {
    prs_kind_e                 kind;
    prs_tag_t                  tag;
    prs_fstat_e                status;
    prs_reason_e               reason;
    logic                      half;
    logic                      chirp_first;
    logic                      chirp_last;
    logic [1:0]                chan;
    prs_cplx_t [NUM_LANES-1:0] smp;
  } prs_cap_t;

  // range fft output in natural bin order, vectors per bin in chan order
  typedef struct packed {
    prs_kind_e                 kind;
    prs_tag_t                  tag;
    prs_fstat_e                status;
    prs_reason_e               reason;
    logic                      half;
    logic                      chirp_first;
    logic                      chirp_last;
    logic [EXP_W-1:0]          exponent;
    logic [1:0]                chan;
    prs_cplx_t [NUM_LANES-1:0] smp;
  } prs_rng_t;

  // per-frame counters carried on the end marker of the capture path
  typedef struct packed {
    logic [23:0] sat_count;
    logic [23:0] blank_count;
  } prs_cap_stats_t;

  // job from prs_seq to prs_dfft
  typedef struct packed {
    prs_tag_t         tag;
    logic             half;
    prs_fstat_e       status;
    prs_reason_e      reason;
    logic [EXP_W-1:0] max_exp;
    prs_cap_stats_t   stats;
  } prs_job_t;

  // range-doppler stream, four channels of one (range, doppler) cell per beat
  typedef struct packed {
    prs_kind_e          kind;
    prs_tag_t           tag;
    prs_fstat_e         status;
    prs_reason_e        reason;
    logic               half;
    logic [RANGE_W-1:0] range_bin;
    logic [DOP_W-1:0]   dop_bin;
    logic [VCH_W-3:0]   vch_group;
    logic               cell_last;
    logic [EXP_W-1:0]   max_exp;
    prs_cap_stats_t     stats;
    prs_cplx_t [3:0]    smp;
  } prs_rd_t;

  // detection from prs_cfar
  typedef struct packed {
    prs_kind_e          kind;
    prs_tag_t           tag;
    prs_fstat_e         status;
    prs_reason_e        reason;
    logic               half;
    logic [RANGE_W-1:0] range_bin;
    logic [DOP_W-1:0]   dop_bin;
    logic [3:0]         band_shift;
    logic [31:0]        power;
    logic [31:0]        noise;
    logic [31:0]        range_lo;
    logic [31:0]        range_hi;
    logic [31:0]        dop_lo;
    logic [31:0]        dop_hi;
    logic [DET_W-1:0]   det_count;
    logic [15:0]        drop_count;
    logic               drop_fifo;
    logic               drop_max;
    logic [EXP_W-1:0]   max_exp;
    prs_cap_stats_t     stats;
  } prs_det_t;

  // beamformed detection from prs_angle
  typedef struct packed {
    prs_det_t    det;
    logic [7:0]  az;
    logic [7:0]  el;
    prs_cplx_t   beam;
    logic [31:0] beam_power;
    logic [31:0] az_lo;
    logic [31:0] az_hi;
    logic [31:0] el_lo;
    logic [31:0] el_hi;
  } prs_beam_t;

  // gather watermark published by prs_dfft
  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] frame;
    logic [RANGE_W-1:0] range_bin;
  } prs_mark_t;

  // memory requests through prs_axi
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]   addr;
    logic [AXI_LEN_W-1:0]    len;
    prs_tag_t                tag;
    logic [BUF_OFFSET_W-1:0] offset;
  } prs_rd_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [BUF_OFFSET_W-1:0] offset;
    prs_tag_t                tag;
    logic                    last;
    logic                    err;
  } prs_rd_dat_t;

  // burst is the requester's own identity of the burst, returned with its response. Every beat of
  // the burst writes bytes 0 to last_byte, so last_byte is all ones except in exponent-table bursts.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]         addr;
    logic [AXI_LEN_W-1:0]          len;
    prs_tag_t                      tag;
    logic [BURST_ID_W-1:0]         burst;
    logic [$clog2(AXI_STRB_W)-1:0] last_byte;
  } prs_wr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } prs_wr_dat_t;

  // poison marks a burst with a beat read uncorrectable from the write buffer
  typedef struct packed {
    prs_tag_t              tag;
    logic                  err;
    logic                  poison;
    logic [BURST_ID_W-1:0] burst;
  } prs_wr_rsp_t;

  // per-requester arbitration settings
  typedef struct packed {
    logic [1:0] prio;
    logic [4:0] limit;
    logic [3:0] qos;
  } prs_axi_port_cfg_t;

  // table write from prs_seq to the working rams of the units
  typedef enum logic [2:0] {
    TBL_RWIN = 3'd0,
    TBL_DWIN = 3'd1,
    TBL_CAL  = 3'd2,
    TBL_IQ   = 3'd3,
    TBL_BAND = 3'd4
  } prs_table_e;

  typedef struct packed {
    prs_table_e        table_id;
    logic [SLOT_W-1:0] slot;
    logic [8:0]        addr;
    logic [31:0]       data;
  } prs_cfg_wr_t;

  // ecc events from every ram wrapper
  typedef enum logic [4:0] {
    RAM_SHADOW    = 5'd0,
    RAM_RWIN      = 5'd1,
    RAM_DWIN      = 5'd2,
    RAM_CAL       = 5'd3,
    RAM_IQ        = 5'd4,
    RAM_RFFT_DLY  = 5'd6,
    RAM_RFFT_REO  = 5'd7,
    RAM_CUBE_BUF  = 5'd8,
    RAM_DFFT_CT   = 5'd9,
    RAM_DFFT_DLY  = 5'd10,
    RAM_DFFT_TR   = 5'd11,
    RAM_CFAR_LINE = 5'd12,
    RAM_CFAR_DET  = 5'd13,
    RAM_ANGLE_VEC = 5'd14,
    RAM_ANGLE_ACC = 5'd15,
    RAM_POST_BUF  = 5'd16,
    RAM_AXI_WBUF  = 5'd17,
    RAM_DFFT_WBUF = 5'd20,
    RAM_ANGLE_STR = 5'd21,
    RAM_ANGLE_DSC = 5'd22,
    RAM_CFAR_FOLD = 5'd23,
    RAM_CFAR_BAND = 5'd24,
    RAM_STEER_REO = 5'd25
  } prs_ram_id_e;


  localparam int unsigned ECC_INST_W = 6;
  localparam int unsigned ECC_COUNT_W = 7;

  // one event per unit and cycle. ram, inst and addr name the first failing read, uncorrectable
  // before corrected, and the counts cover every failing read of the cycle. A flag set with a
  // count of 0 counts as one.
  typedef struct packed {
    logic                   corr;
    logic                   uncorr;
    prs_ram_id_e            ram;
    logic [15:0]            addr;
    logic                   tag_valid;
    prs_tag_t               tag;
    logic [ECC_INST_W-1:0]  inst;
    logic [ECC_COUNT_W-1:0] corr_count;
    logic [ECC_COUNT_W-1:0] uncorr_count;
  } prs_ecc_evt_t;

  typedef struct packed {
    logic                  arm;
    logic                  double_bit;
    prs_ram_id_e           ram;
    logic [ECC_INST_W-1:0] inst;
  } prs_ecc_inj_t;

  // what a unit reports of one failing ram read, merged by prs_ecc_merge
  typedef struct packed {
    prs_ram_id_e           ram;
    logic [ECC_INST_W-1:0] inst;
    logic [15:0]           addr;
    logic                  tag_valid;
    prs_tag_t              tag;
  } prs_ecc_info_t;

  // abort broadcast from prs_seq
  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] frame;
    prs_reason_e        reason;
  } prs_abort_t;

  // cube half state from prs_seq, looked up by the frame that a unit starts or works on
  typedef struct packed {
    logic               owned;
    logic [FRAME_W-1:0] frame;
    logic               aborted;
    prs_reason_e        reason;
  } prs_half_t;

  localparam int unsigned NUM_HALVES = 2;

  // error event into prs_safe_regs
  typedef enum logic [1:0] {
    SEV_INFO  = 2'd0,
    SEV_MINOR = 2'd1,
    SEV_MAJOR = 2'd2
  } prs_sev_e;

  typedef struct packed {
    logic               valid;
    prs_sev_e           sev;
    prs_reason_e        reason;
    logic [FRAME_W-1:0] frame;
  } prs_err_evt_t;

  // slot states
  typedef enum logic [2:0] {
    SLOT_IDLE     = 3'd0,
    SLOT_CHECKING = 3'd1,
    SLOT_LOADING  = 3'd2,
    SLOT_ARMED    = 3'd3,
    SLOT_ACTIVE   = 3'd4
  } prs_slot_state_e;


  // register settings fanned out by prs_safe_regs
  typedef struct packed {
    logic                             enable;
    logic [AXI_ADDR_W-1:0]            cube_base0;
    logic [AXI_ADDR_W-1:0]            cube_base1;
    logic [AXI_ADDR_W-1:0]            half_size;
    logic [AXI_ADDR_W-1:0]            ring_base;
    logic [RING_IDX_W:0]              ring_size;
    logic [RING_IDX_W:0]              ring_tail;
    prs_axi_port_cfg_t [RD_PORTS-1:0] rd_port;
    prs_axi_port_cfg_t [WR_PORTS-1:0] wr_port;
    logic [4:0]                       cube_reserve;
    logic [4:0]                       dfft_capture_limit;
  } prs_regs_cfg_t;

  // commit request from the register file
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [31:0]        crc;
    logic               at_frame;
    logic [FRAME_W-1:0] frame;
  } prs_commit_req_t;

  typedef enum logic [2:0] {
    CMT_NONE     = 3'd0,
    CMT_BUSY     = 3'd1,
    CMT_ARMED    = 3'd2,
    CMT_ACTIVE   = 3'd3,
    CMT_REJECTED = 3'd4
  } prs_commit_result_e;

  typedef struct packed {
    prs_commit_result_e result;
    prs_reason_e        reason;
    logic [SLOT_W-1:0]  slot;
    logic               frame_valid;
    logic [FRAME_W-1:0] frame;
  } prs_commit_stat_t;

  // shadow ram window access from apb
  typedef struct packed {
    logic                    write;
    logic [SLOT_W-1:0]       slot;
    logic [IMAGE_ADDR_W-1:0] word;
    logic [31:0]             wdata;
  } prs_shadow_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } prs_shadow_rsp_t;

  // sequencer status for the register file
  typedef struct packed {
    prs_slot_state_e [NUM_SLOTS-1:0] slot_state;
    logic                            running_valid;
    logic [SLOT_W-1:0]               running_slot;
    logic [FRAME_W-1:0]              next_frame;
    logic                            capture_busy;
    logic                            process_busy;
  } prs_seq_stat_t;

  // frame closed by prs_post
  typedef struct packed {
    prs_tag_t         tag;
    prs_fstat_e       status;
    logic             recorded;
    logic [DET_W-1:0] det_count;
    logic [15:0]      drop_count;
  } prs_close_t;

  // capture end report from prs_cube_wr
  typedef struct packed {
    prs_tag_t         tag;
    prs_fstat_e       status;
    prs_reason_e      reason;
    logic [EXP_W-1:0] max_exp;
  } prs_cap_done_t;

  // frame start and chirp events from prs_ingress
  typedef struct packed {
    logic               frame_start;
    logic               chirp_start;
    logic               chirp_end;
    logic               frame_end;
    logic               aborted;
    prs_reason_e        reason;
    logic [FRAME_W-1:0] frame;
  } prs_ing_evt_t;

  // frame start decision from prs_seq, answered one or more cycles after the request
  typedef struct packed {
    logic              accept;
    logic [SLOT_W-1:0] slot;
    logic              half;
    prs_reason_e       reason;
  } prs_start_rsp_t;


  // bursts in flight per frame, kept by prs_axi
  localparam int unsigned INFLIGHT_ENTRIES = 8;

  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] frame;
    logic [5:0]         count;
  } prs_inflight_t;

  // ecc event sources
  localparam int unsigned ECC_SRC_DFE = 0;
  localparam int unsigned ECC_SRC_RFFT = 1;
  localparam int unsigned ECC_SRC_CUBE = 2;
  localparam int unsigned ECC_SRC_DFFT = 3;
  localparam int unsigned ECC_SRC_CFAR = 4;
  localparam int unsigned ECC_SRC_ANGLE = 5;
  localparam int unsigned ECC_SRC_POST = 6;
  localparam int unsigned ECC_SRC_AXI = 7;
  localparam int unsigned ECC_SRC_SEQ = 8;
  localparam int unsigned ECC_SRCS = 9;

  // error event sources
  localparam int unsigned ERR_SRC_ING = 0;
  localparam int unsigned ERR_SRC_SEQ = 1;
  localparam int unsigned ERR_SRC_CUBE = 2;
  localparam int unsigned ERR_SRC_CFAR = 3;
  localparam int unsigned ERR_SRC_ANGLE = 4;
  localparam int unsigned ERR_SRC_POST = 5;
  localparam int unsigned ERR_SRC_AXI = 6;
  localparam int unsigned ERR_SRCS = 7;

  // tag comparison helpers
  function automatic logic frame_after(input logic [FRAME_W-1:0] a, input logic [FRAME_W-1:0] b);
    logic [FRAME_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[FRAME_W-1];
  endfunction

endpackage
