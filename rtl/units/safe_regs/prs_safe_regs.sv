module prs_safe_regs
  import prs_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // apb4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    // strobes are treated as all set and protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // settings and sequencer
    output prs_regs_cfg_t    regs_all_cfg,
    output logic             regs_seq_commit_valid,
    output prs_commit_req_t  regs_seq_commit,
    input  prs_commit_stat_t seq_regs_commit_stat,
    input  logic             seq_regs_commit_event,
    output logic             regs_seq_shadow_valid,
    output prs_shadow_req_t  regs_seq_shadow,
    input  logic             seq_regs_shadow_ready,
    input  prs_shadow_rsp_t  seq_regs_shadow_rsp,
    input  prs_seq_stat_t    seq_regs_stat,

    // ring and frame closes
    output logic                      regs_post_ring_restart,
    input  logic       [RING_IDX_W:0] post_regs_head,
    input  logic                      post_regs_close_valid,
    // the tag and detection count of a close are not counted here
    /* verilator lint_off UNUSEDSIGNAL */
    input  prs_close_t                post_regs_close,
    /* verilator lint_on UNUSEDSIGNAL */

    // errors and ecc
    input  prs_err_evt_t [ERR_SRCS-1:0] all_regs_err,
    input  prs_ecc_evt_t [ECC_SRCS-1:0] all_regs_ecc_evt,
    output prs_ecc_inj_t                regs_all_ecc_inj,
    input  logic         [ECC_SRCS-1:0] all_regs_ecc_inj_done,

    // interrupts and error pair
    output logic irq_frame,
    output logic irq_ring,
    output logic irq_profile,
    output logic irq_error,
    output logic err_minor,
    output logic err_major
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] A_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] A_VERSION = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] A_CUBE0_LO = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] A_CUBE0_HI = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] A_CUBE1_LO = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] A_CUBE1_HI = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] A_HALF_SIZE = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] A_RING_LO = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] A_RING_HI = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] A_RING_SIZE = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] A_RING_HEAD = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] A_RING_TAIL = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] A_RING_THRESH = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] A_COMMIT_CRC = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] A_COMMIT_FRAME = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] A_COMMIT = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] A_COMMIT_STATUS = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] A_SLOT_STATE = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] A_FRAME_COUNT = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_STATUS = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_ENABLE = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] A_ERR_MINOR_CNT = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] A_ERR_MAJOR_CNT = 16'h0074;
  localparam logic [APB_ADDR_W-1:0] A_ERR_LAST_MINOR = 16'h0078;
  localparam logic [APB_ADDR_W-1:0] A_ERR_LAST_MAJOR = 16'h007C;
  localparam logic [APB_ADDR_W-1:0] A_ERR_CLEAR = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] A_ERR_FIRST_MINOR = 16'h00D8;
  localparam logic [APB_ADDR_W-1:0] A_ERR_FIRST_MAJOR = 16'h00DC;
  localparam logic [APB_ADDR_W-1:0] A_AXI_RD_CFG0 = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] A_AXI_WR_CFG0 = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] A_AXI_CAPTURE = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] A_ECC_INJECT = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] A_ECC_CORR_CNT = 16'h00B4;
  localparam logic [APB_ADDR_W-1:0] A_ECC_UNCORR_CNT = 16'h00B8;
  localparam logic [APB_ADDR_W-1:0] A_ECC_LAST = 16'h00BC;
  localparam logic [APB_ADDR_W-1:0] A_FRAMES_DONE = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] A_FRAMES_ABORTED = 16'h00C4;
  localparam logic [APB_ADDR_W-1:0] A_FRAMES_DROPPED = 16'h00C8;
  localparam logic [APB_ADDR_W-1:0] A_DET_DROPPED = 16'h00CC;
  localparam logic [APB_ADDR_W-1:0] A_AXI_ERRORS = 16'h00D0;

  localparam logic [31:0] ID_VALUE = 32'h5052_5331;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [RING_IDX_W:0] RING_SIZE_RESET = (RING_IDX_W + 1)'(RING_MIN_RECORDS);
  localparam prs_axi_port_cfg_t RD_PORT_RESET = '{prio: 2'd1, limit: 5'd16, qos: 4'd0};
  localparam prs_axi_port_cfg_t [WR_PORTS-1:0] WR_PORT_RESET = '{
      '{prio: 2'd2, limit: 5'd4, qos: 4'd0},
      '{prio: 2'd1, limit: 5'd16, qos: 4'd0},
      '{prio: 2'd3, limit: 5'd16, qos: 4'd0}
  };
  localparam int unsigned IRQ_FRAME = 0;
  localparam int unsigned IRQ_RING = 1;
  localparam int unsigned IRQ_PROFILE = 2;
  localparam int unsigned IRQ_ERROR = 3;

  logic                               access;
  logic                               shadow_hit;
  logic                               reg_access;
  logic                               write_access;
  logic                               reg_write;
  logic                               reg_read;
  logic              [APB_ADDR_W-1:0] addr;
  logic                               mapped;
  logic                               settings_busy;
  logic                               lockable;
  logic                               ring_write;
  logic              [  RING_IDX_W:0] ring_head;
  logic                               size_legal;
  logic              [RING_IDX_W-6:0] size_bits;
  logic              [  RING_IDX_W:0] tail_new;
  logic                               tail_in_range;
  logic                               tail_from_tail;
  logic                               tail_to_head;
  logic                               tail_legal;
  logic                               write_refused;
  logic                               write_err;
  logic                               write_ok;
  logic              [          31:0] rdata;

  logic                               read_wait_q;
  logic                               setup_seen_q;
  logic                               unmapped_q;
  logic                               lockable_q;
  logic                               write_refused_q;
  logic              [          31:0] read_data_q;
  logic                               read_err_q;
  logic                               enable_q;
  logic              [          19:0] cube0_lo_q;
  logic              [           7:0] cube0_hi_q;
  logic              [          19:0] cube1_lo_q;
  logic              [           7:0] cube1_hi_q;
  logic              [          19:0] half_size_q;
  logic              [          26:0] ring_lo_q;
  logic              [           7:0] ring_hi_q;
  logic              [  RING_IDX_W:0] ring_size_q;
  logic              [  RING_IDX_W:0] ring_tail_q;
  logic              [  RING_IDX_W:0] ring_thresh_q;
  logic              [          31:0] commit_crc_q;
  logic              [     FRAME_W:0] commit_frame_q;
  logic                               commit_valid_q;
  prs_commit_req_t                    commit_q;
  logic              [           3:0] irq_status_q;
  logic              [           3:0] irq_enable_q;
  prs_axi_port_cfg_t [  RD_PORTS-1:0] rd_port_q;
  prs_axi_port_cfg_t [  WR_PORTS-1:0] wr_port_q;
  logic              [           4:0] cube_reserve_q;
  logic              [           4:0] dfft_limit_q;
  prs_ecc_inj_t                       inj_q;
  logic                               inj_written_q;
  logic              [           1:0] ring_restart_q;
  logic              [          31:0] frame_count_q;
  logic              [   FRAME_W-1:0] seen_next_frame_q;
  logic              [          31:0] frames_done_q;
  logic              [          31:0] frames_aborted_q;
  logic              [          31:0] frames_dropped_q;
  logic              [          31:0] det_dropped_q;
  logic              [RING_IDX_W+1:0] unread_partial_q;
  logic                               wrap_differs_q;
  logic              [  RING_IDX_W:0] ring_size_2q;
  logic              [RING_IDX_W+1:0] unread_q;
  logic                               ring_level_q;
  logic              [           3:0] irq_out_q;

  logic                               busy_slot_valid;
  logic              [          31:0] minor_count;
  logic              [          31:0] major_count;
  logic              [          31:0] last_minor;
  logic              [          31:0] last_major;
  logic              [          31:0] ecc_corr_count;
  logic              [          31:0] ecc_uncorr_count;
  logic              [          31:0] ecc_last;
  logic              [          31:0] first_minor;
  logic              [          31:0] first_major;
  logic              [          31:0] axi_errors;
  logic                               logged;

  // access decode
  assign access     = apb_psel & apb_penable;
  assign shadow_hit = apb_paddr[APB_ADDR_W-1];
  assign reg_access = access & ~shadow_hit;
  assign addr       = {apb_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    mapped = 1'b1;
    unique case (addr)
      A_ID, A_VERSION, A_CTRL, A_STATUS, A_CUBE0_LO, A_CUBE0_HI, A_CUBE1_LO, A_CUBE1_HI,
      A_HALF_SIZE, A_RING_LO, A_RING_HI, A_RING_SIZE, A_RING_HEAD, A_RING_TAIL, A_RING_THRESH,
      A_COMMIT_CRC, A_COMMIT_FRAME, A_COMMIT, A_COMMIT_STATUS, A_SLOT_STATE, A_FRAME_COUNT,
      A_IRQ_STATUS, A_IRQ_ENABLE, A_ERR_MINOR_CNT, A_ERR_MAJOR_CNT, A_ERR_LAST_MINOR,
      A_ERR_LAST_MAJOR, A_ERR_CLEAR, A_ERR_FIRST_MINOR, A_ERR_FIRST_MAJOR, 16'h0090, 16'h0094,
      16'h0098, 16'h009C, 16'h00A0, 16'h00A4,
      16'h00A8, A_AXI_CAPTURE, A_ECC_INJECT, A_ECC_CORR_CNT, A_ECC_UNCORR_CNT, A_ECC_LAST,
      A_FRAMES_DONE, A_FRAMES_ABORTED, A_FRAMES_DROPPED, A_DET_DROPPED, A_AXI_ERRORS:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // ring and cube settings are frozen while enabled or while any frame is captured or processed,
  // and the ring size must be a legal power of two
  assign settings_busy = enable_q | seq_regs_stat.capture_busy | seq_regs_stat.process_busy;
  assign lockable = addr inside {A_CUBE0_LO, A_CUBE0_HI, A_CUBE1_LO, A_CUBE1_HI, A_HALF_SIZE,
                                 A_RING_LO, A_RING_HI, A_RING_SIZE};
  assign write_access = reg_access & apb_pwrite;
  assign reg_write = write_access & setup_seen_q;
  assign reg_read = reg_access & ~apb_pwrite;
  assign write_err = unmapped_q || (lockable_q && settings_busy) || write_refused_q;
  assign write_ok = reg_write & ~write_err;

  // write checks
  // The address decode and the RING_SIZE and RING_TAIL value checks of a write are made in the
  // setup phase and registered, so the PADDR and PWDATA decode stays out of the PSLVERR path.
  // Index and wrap compare as one number because both indices are below RING_SIZE.
  assign size_bits = apb_pwdata[RING_IDX_W:6];
  assign size_legal = (apb_pwdata[31:RING_IDX_W+1] == '0) && (apb_pwdata[5:0] == '0)
      && (size_bits != '0) && ((size_bits & (size_bits - 1'b1)) == '0);

  assign tail_new = {apb_pwdata[31], apb_pwdata[RING_IDX_W-1:0]};
  assign tail_in_range = (apb_pwdata[RING_IDX_W-1:0] & ~(ring_size_q[RING_IDX_W-1:0] - 1'b1)) == '0;
  assign tail_from_tail = tail_new >= ring_tail_q;
  assign tail_to_head = tail_new <= ring_head;
  assign tail_legal = tail_in_range && ((ring_tail_q <= ring_head) ? (tail_from_tail && tail_to_head)
                                                                   : (tail_from_tail || tail_to_head));

  assign write_refused = (addr == A_RING_SIZE && !size_legal) || (addr == A_RING_TAIL && !tail_legal);

  // a write whose setup phase fell in reset waits one cycle for the checks
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      setup_seen_q <= 1'b0;
    end else begin
      setup_seen_q <= apb_psel & ~(apb_penable & apb_pready);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      unmapped_q      <= 1'b0;
      lockable_q      <= 1'b0;
      write_refused_q <= 1'b0;
    end else if (apb_psel && !setup_seen_q) begin
      unmapped_q      <= !mapped;
      lockable_q      <= lockable;
      write_refused_q <= write_refused;
    end
  end

  // read data
  always_comb begin
    rdata = '0;
    unique case (addr)
      A_ID: rdata = ID_VALUE;
      A_VERSION: rdata = VERSION_VALUE;
      A_CTRL: rdata = {31'd0, enable_q};
      A_STATUS: begin
        rdata[0]     = enable_q;
        rdata[1]     = seq_regs_stat.capture_busy;
        rdata[2]     = seq_regs_stat.process_busy;
        rdata[4]     = seq_regs_stat.running_valid;
        rdata[6:5]   = seq_regs_stat.running_slot;
        rdata[31:16] = seq_regs_stat.next_frame;
      end
      A_CUBE0_LO: rdata = {cube0_lo_q, 12'd0};
      A_CUBE0_HI: rdata = {24'd0, cube0_hi_q};
      A_CUBE1_LO: rdata = {cube1_lo_q, 12'd0};
      A_CUBE1_HI: rdata = {24'd0, cube1_hi_q};
      A_HALF_SIZE: rdata = {half_size_q, 12'd0};
      A_RING_LO: rdata = {ring_lo_q, 5'd0};
      A_RING_HI: rdata = {24'd0, ring_hi_q};
      A_RING_SIZE: rdata = 32'(ring_size_q);
      A_RING_HEAD: rdata = {ring_head[RING_IDX_W], 11'd0, ring_head[RING_IDX_W-1:0]};
      A_RING_TAIL: rdata = {ring_tail_q[RING_IDX_W], 11'd0, ring_tail_q[RING_IDX_W-1:0]};
      A_RING_THRESH: rdata = 32'(ring_thresh_q);
      A_COMMIT_CRC: rdata = commit_crc_q;
      A_COMMIT_FRAME: rdata = 32'(commit_frame_q);
      A_COMMIT_STATUS: begin
        rdata[2:0]   = seq_regs_commit_stat.result;
        rdata[8:4]   = seq_regs_commit_stat.reason;
        rdata[11:10] = seq_regs_commit_stat.slot;
        rdata[12]    = seq_regs_commit_stat.frame_valid;
        rdata[31:16] = seq_regs_commit_stat.frame;
      end
      A_SLOT_STATE: begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          rdata[4*slot+:3] = seq_regs_stat.slot_state[slot];
        end
      end
      A_FRAME_COUNT: rdata = frame_count_q;
      A_IRQ_STATUS: rdata = {28'd0, irq_status_q[3:2], ring_level_q, irq_status_q[0]};
      A_IRQ_ENABLE: rdata = {28'd0, irq_enable_q};
      A_ERR_MINOR_CNT: rdata = minor_count;
      A_ERR_MAJOR_CNT: rdata = major_count;
      A_ERR_LAST_MINOR: rdata = last_minor;
      A_ERR_LAST_MAJOR: rdata = last_major;
      A_ERR_FIRST_MINOR: rdata = first_minor;
      A_ERR_FIRST_MAJOR: rdata = first_major;
      A_AXI_CAPTURE: rdata = {19'd0, dfft_limit_q, 3'd0, cube_reserve_q};
      A_ECC_INJECT: rdata = {inj_q.arm, 9'd0, inj_q.inst, 7'd0, inj_q.double_bit, 3'd0, inj_q.ram};
      A_ECC_CORR_CNT: rdata = ecc_corr_count;
      A_ECC_UNCORR_CNT: rdata = ecc_uncorr_count;
      A_ECC_LAST: rdata = ecc_last;
      A_FRAMES_DONE: rdata = frames_done_q;
      A_FRAMES_ABORTED: rdata = frames_aborted_q;
      A_FRAMES_DROPPED: rdata = frames_dropped_q;
      A_DET_DROPPED: rdata = det_dropped_q;
      A_AXI_ERRORS: rdata = axi_errors;
      default: begin
        for (int port = 0; port < RD_PORTS; port++) begin
          if (addr == A_AXI_RD_CFG0 + APB_ADDR_W'(4 * port)) begin
            rdata = {
              16'd0, rd_port_q[port].qos, 3'd0, rd_port_q[port].limit, 2'd0, rd_port_q[port].prio
            };
          end
        end
        for (int port = 0; port < WR_PORTS; port++) begin
          if (addr == A_AXI_WR_CFG0 + APB_ADDR_W'(4 * port)) begin
            rdata = {
              16'd0, wr_port_q[port].qos, 3'd0, wr_port_q[port].limit, 2'd0, wr_port_q[port].prio
            };
          end
        end
      end
    endcase
  end

  // apb answer; the shadow window waits for the sequencer
  assign regs_seq_shadow_valid = access & shadow_hit;
  assign regs_seq_shadow.write = apb_pwrite;
  assign regs_seq_shadow.slot  = apb_paddr[14:13];
  assign regs_seq_shadow.word  = apb_paddr[12:2];
  assign regs_seq_shadow.wdata = apb_pwdata;

  // a register read waits one cycle, so the read mux ends in a flop instead of at the port
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= reg_read & ~read_wait_q;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_data_q <= '0;
      read_err_q  <= 1'b0;
    end else if (reg_read && !read_wait_q) begin
      read_data_q <= mapped ? rdata : '0;
      read_err_q  <= !mapped;
    end
  end

  // the address is not decoded without PSEL, so PREADY and PSLVERR stay known while PADDR is not
  assign apb_pready = (apb_psel && shadow_hit) ? seq_regs_shadow_ready
      : !(reg_read && !read_wait_q) && !(write_access && !setup_seen_q);
  assign apb_prdata = shadow_hit ? seq_regs_shadow_rsp.rdata : read_wait_q ? read_data_q : '0;
  assign apb_pslverr = (apb_psel && shadow_hit) ? (seq_regs_shadow_ready & seq_regs_shadow_rsp.err)
      : read_wait_q ? read_err_q : (reg_write & write_err);

  assign busy_slot_valid = access & shadow_hit & apb_pwrite & seq_regs_shadow_ready & seq_regs_shadow_rsp.err;

  // control and addresses
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      enable_q <= 1'b0;
    end else if (write_ok && addr == A_CTRL) begin
      enable_q <= apb_pwdata[0];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube0_lo_q  <= '0;
      cube0_hi_q  <= '0;
      cube1_lo_q  <= '0;
      cube1_hi_q  <= '0;
      half_size_q <= '0;
      ring_lo_q   <= '0;
      ring_hi_q   <= '0;
      ring_size_q <= RING_SIZE_RESET;
    end else if (write_ok) begin
      unique case (addr)
        A_CUBE0_LO: cube0_lo_q <= apb_pwdata[31:12];
        A_CUBE0_HI: cube0_hi_q <= apb_pwdata[7:0];
        A_CUBE1_LO: cube1_lo_q <= apb_pwdata[31:12];
        A_CUBE1_HI: cube1_hi_q <= apb_pwdata[7:0];
        A_HALF_SIZE: half_size_q <= apb_pwdata[31:12];
        A_RING_LO: ring_lo_q <= apb_pwdata[31:5];
        A_RING_HI: ring_hi_q <= apb_pwdata[7:0];
        A_RING_SIZE: ring_size_q <= apb_pwdata[RING_IDX_W:0];
        default: ;
      endcase
    end
  end

  // ring tail and threshold; a new ring starts empty
  assign ring_write = write_ok & (addr inside {A_RING_LO, A_RING_HI, A_RING_SIZE});

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_tail_q <= '0;
    end else if (ring_write) begin
      ring_tail_q <= '0;
    end else if (write_ok && addr == A_RING_TAIL) begin
      ring_tail_q <= {apb_pwdata[31], apb_pwdata[RING_IDX_W-1:0]};
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_thresh_q <= '0;
    end else if (write_ok && addr == A_RING_THRESH) begin
      ring_thresh_q <= apb_pwdata[RING_IDX_W:0];
    end
  end

  // commit
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_crc_q   <= '0;
      commit_frame_q <= '0;
    end else if (write_ok && addr == A_COMMIT_CRC) begin
      commit_crc_q <= apb_pwdata;
    end else if (write_ok && addr == A_COMMIT_FRAME) begin
      commit_frame_q <= apb_pwdata[FRAME_W:0];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      commit_valid_q <= 1'b0;
      commit_q       <= '0;
    end else begin
      commit_valid_q <= write_ok & (addr == A_COMMIT);
      if (write_ok && addr == A_COMMIT) begin
        commit_q.slot     <= apb_pwdata[SLOT_W-1:0];
        commit_q.crc      <= commit_crc_q;
        commit_q.at_frame <= commit_frame_q[FRAME_W];
        commit_q.frame    <= commit_frame_q[FRAME_W-1:0];
      end
    end
  end

  // memory port settings
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_port_q      <= {RD_PORTS{RD_PORT_RESET}};
      wr_port_q      <= WR_PORT_RESET;
      cube_reserve_q <= 5'd8;
      dfft_limit_q   <= 5'd6;
    end else if (write_ok) begin
      for (int port = 0; port < RD_PORTS; port++) begin
        if (addr == A_AXI_RD_CFG0 + APB_ADDR_W'(4 * port)) begin
          rd_port_q[port] <= '{
              prio: apb_pwdata[1:0],
              limit: apb_pwdata[8:4],
              qos: apb_pwdata[15:12]
          };
        end
      end
      for (int port = 0; port < WR_PORTS; port++) begin
        if (addr == A_AXI_WR_CFG0 + APB_ADDR_W'(4 * port)) begin
          wr_port_q[port] <= '{
              prio: apb_pwdata[1:0],
              limit: apb_pwdata[8:4],
              qos: apb_pwdata[15:12]
          };
        end
      end
      if (addr == A_AXI_CAPTURE) begin
        cube_reserve_q <= apb_pwdata[4:0];
        dfft_limit_q   <= apb_pwdata[12:8];
      end
    end
  end

  // ecc injection, disarmed once the flip has been written
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inj_written_q <= 1'b0;
    end else begin
      inj_written_q <= write_ok & (addr == A_ECC_INJECT);
    end
  end

  // a done seen in the cycle after a write belongs to the arm it replaced
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inj_q <= '{arm: 1'b0, double_bit: 1'b0, ram: RAM_SHADOW, inst: '0};
    end else if (write_ok && addr == A_ECC_INJECT) begin
      inj_q <= '{
          arm: apb_pwdata[31],
          double_bit: apb_pwdata[8],
          ram: prs_ram_id_e'(apb_pwdata[4:0]),
          inst: apb_pwdata[16+:ECC_INST_W]
      };
    end else if (|all_regs_ecc_inj_done && !inj_written_q) begin
      inj_q.arm <= 1'b0;
    end
  end

  // frame counters
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_count_q     <= '0;
      seen_next_frame_q <= '0;
    end else if (seq_regs_stat.next_frame != seen_next_frame_q) begin
      frame_count_q     <= frame_count_q + 1'b1;
      seen_next_frame_q <= seq_regs_stat.next_frame;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frames_done_q    <= '0;
      frames_aborted_q <= '0;
      frames_dropped_q <= '0;
      det_dropped_q    <= '0;
    end else if (post_regs_close_valid) begin
      unique case (post_regs_close.status)
        FST_GOOD, FST_TRUNCATED: frames_done_q <= frames_done_q + 1'b1;
        FST_ABORTED:             frames_aborted_q <= frames_aborted_q + 1'b1;
        default:                 frames_dropped_q <= frames_dropped_q + 1'b1;
      endcase
      if ({1'b0, det_dropped_q} + 33'(post_regs_close.drop_count) > 33'hFFFF_FFFF) begin
        det_dropped_q <= '1;
      end else begin
        det_dropped_q <= det_dropped_q + 32'(post_regs_close.drop_count);
      end
    end
  end

  // prs_post sets its head to 0 two cycles after the settings change, so the old head is hidden
  // until then to keep it away from the new tail
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_restart_q <= '0;
    end else begin
      ring_restart_q <= {ring_restart_q[0], ring_write};
    end
  end

  assign ring_head = (ring_restart_q != '0) ? '0 : post_regs_head;
  assign regs_post_ring_restart = ring_restart_q[0];

  // unread ring records, head minus tail with the wrap bits
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      unread_partial_q <= '0;
      wrap_differs_q   <= 1'b0;
      ring_size_2q     <= '0;
      unread_q         <= '0;
      ring_level_q     <= 1'b0;
    end else begin
      unread_partial_q <= (RING_IDX_W + 2)'(ring_head[RING_IDX_W-1:0])
                        - (RING_IDX_W + 2)'(ring_tail_q[RING_IDX_W-1:0]);
      wrap_differs_q <= ring_head[RING_IDX_W] ^ ring_tail_q[RING_IDX_W];
      ring_size_2q <= ring_size_q;
      unread_q <= unread_partial_q + (wrap_differs_q ? (RING_IDX_W + 2)'(ring_size_2q) : '0);
      ring_level_q <= (ring_thresh_q != '0) && (unread_q >= (RING_IDX_W + 2)'(ring_thresh_q));
    end
  end

  // interrupt status: a new event wins over a clear in the same cycle
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_status_q <= '0;
    end else begin
      if (write_ok && addr == A_IRQ_STATUS) begin
        irq_status_q[IRQ_FRAME]   <= irq_status_q[IRQ_FRAME] & ~apb_pwdata[IRQ_FRAME];
        irq_status_q[IRQ_PROFILE] <= irq_status_q[IRQ_PROFILE] & ~apb_pwdata[IRQ_PROFILE];
        irq_status_q[IRQ_ERROR]   <= irq_status_q[IRQ_ERROR] & ~apb_pwdata[IRQ_ERROR];
      end
      if (post_regs_close_valid && post_regs_close.recorded) begin
        irq_status_q[IRQ_FRAME] <= 1'b1;
      end
      if (seq_regs_commit_event) begin
        irq_status_q[IRQ_PROFILE] <= 1'b1;
      end
      if (logged) begin
        irq_status_q[IRQ_ERROR] <= 1'b1;
      end
      irq_status_q[IRQ_RING] <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_enable_q <= '0;
    end else if (write_ok && addr == A_IRQ_ENABLE) begin
      irq_enable_q <= apb_pwdata[3:0];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_out_q <= '0;
    end else begin
      irq_out_q <= {irq_status_q[3:2], ring_level_q, irq_status_q[0]} & irq_enable_q;
    end
  end

  // error log and ecc counters
  prs_safe_regs_log u_log (
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .all_regs_err    (all_regs_err),
      .all_regs_ecc_evt(all_regs_ecc_evt),
      .busy_slot_valid (busy_slot_valid),
      .busy_slot_frame (seq_regs_stat.next_frame),
      .clear_minor     (write_ok && addr == A_ERR_CLEAR && apb_pwdata[0]),
      .clear_major     (write_ok && addr == A_ERR_CLEAR && apb_pwdata[1]),
      .clear_ecc_corr  (write_ok && addr == A_ECC_CORR_CNT),
      .clear_ecc_uncorr(write_ok && addr == A_ECC_UNCORR_CNT),
      .minor_count     (minor_count),
      .major_count     (major_count),
      .last_minor      (last_minor),
      .last_major      (last_major),
      .first_minor     (first_minor),
      .first_major     (first_major),
      .ecc_corr_count  (ecc_corr_count),
      .ecc_uncorr_count(ecc_uncorr_count),
      .ecc_last        (ecc_last),
      .axi_errors      (axi_errors),
      .err_minor       (err_minor),
      .err_major       (err_major),
      .logged          (logged)
  );

  // outputs
  assign regs_all_cfg.enable             = enable_q;
  assign regs_all_cfg.cube_base0         = {cube0_hi_q, cube0_lo_q, 12'd0};
  assign regs_all_cfg.cube_base1         = {cube1_hi_q, cube1_lo_q, 12'd0};
  assign regs_all_cfg.half_size          = {8'd0, half_size_q, 12'd0};
  assign regs_all_cfg.ring_base          = {ring_hi_q, ring_lo_q, 5'd0};
  assign regs_all_cfg.ring_size          = ring_size_q;
  assign regs_all_cfg.ring_tail          = ring_tail_q;
  assign regs_all_cfg.rd_port            = rd_port_q;
  assign regs_all_cfg.wr_port            = wr_port_q;
  assign regs_all_cfg.cube_reserve       = cube_reserve_q;
  assign regs_all_cfg.dfft_capture_limit = dfft_limit_q;

  assign regs_seq_commit_valid           = commit_valid_q;
  assign regs_seq_commit                 = commit_q;
  // the arm drops for the cycle after a write, so a RAM that has just taken the replaced arm is
  // free to take the new one
  assign regs_all_ecc_inj.arm            = inj_q.arm & ~inj_written_q;
  assign regs_all_ecc_inj.double_bit     = inj_q.double_bit;
  assign regs_all_ecc_inj.ram            = inj_q.ram;
  assign regs_all_ecc_inj.inst           = inj_q.inst;

  assign irq_frame                       = irq_out_q[IRQ_FRAME];
  assign irq_ring                        = irq_out_q[IRQ_RING];
  assign irq_profile                     = irq_out_q[IRQ_PROFILE];
  assign irq_error                       = irq_out_q[IRQ_ERROR];

endmodule
