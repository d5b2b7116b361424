// Register block

module hd_regs
  import hd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic      [APB_ADDR_W-1:0] i_paddr,
    input  logic      [          31:0] i_pwdata,
    input  logic      [           3:0] i_pstrb,
    input  logic      [           2:0] i_pprot,
    output logic                       o_pready,
    output logic      [          31:0] o_prdata,
    output logic                       o_pslverr,
    output logic                       o_irq,
    output logic                       o_dp_rst_n,
    output logic                       o_srst,
    output logic                       o_idle,
    output logic                       o_run,
    output cfg_t                       o_cfg,
    input  logic                       i_slot_start,
    input  logic                       i_slot_valid,
    input  logic      [           1:0] i_slot_phase,
    input  symcnt_t                    i_slot_count,
    output logic                       o_commit_arm,
    input  logic                       i_tag_done,
    output logic                       o_restart,
    output logic                       o_capture,
    output logic                       o_snapshot,
    input  status_t                    i_status,
    input  hw_event_t                  i_hw_event,
    input  logic      [      NSAT-1:0] i_sat,
    output logic                       o_tap_we,
    output logic      [PATH_IDX_W-1:0] o_tap_path,
    output logic      [ TAP_IDX_W-1:0] o_tap_idx,
    output ctap_t                      o_tap_wdata,
    input  ctap_t                      i_tap_rdata,
    output logic                       o_cap_rd,
    output logic      [CAP_ADDR_W-1:0] o_cap_addr,
    input  logic      [CAP_WORD_W-1:0] i_cap_rdata,
    input  logic                       i_cap_rvalid
);

  // Register fields
  localparam int COMMIT_GO_LSB = 0;
  localparam int COMMIT_AT_LSB = 1;
  localparam int COMMIT_PENDING_LSB = 8;
  localparam int COMMIT_TAGGED_LSB = 9;
  localparam int COMMIT_LATE_LSB = 10;

  localparam int STATUS_RUNNING_LSB = 0;
  localparam int STATUS_IDLE_LSB = 1;
  localparam int STATUS_SRST_BUSY_LSB = 2;
  localparam int STATUS_RESTART_PENDING_LSB = 3;
  localparam int STATUS_CAPTURE_PENDING_LSB = 4;
  localparam int STATUS_SNAPSHOT_PENDING_LSB = 5;
  localparam int STATUS_LOCK_H_LSB = 8;
  localparam int STATUS_LOCK_V_LSB = 9;

  localparam int TAP_ADDR_INDEX_LSB = 0;
  localparam int TAP_ADDR_PATH_LSB = 8;
  localparam int TAP_ADDR_AUTO_INC_LSB = 16;

  localparam int ACQ_STATUS_STATE_LSB = 0;
  localparam int ACQ_STATUS_RESTARTS_LSB = 8;
  localparam int ACQ_STATUS_LOCK_H_LSB = 16;
  localparam int ACQ_STATUS_LOCK_V_LSB = 17;

  localparam int CAP_ADDR_INDEX_LSB = 0;
  localparam int CAP_ADDR_AUTO_INC_LSB = 16;
  localparam int CAP_STATUS_BUSY_LSB = 0;

  localparam int BUILD_NTAPS_LSB = 0;
  localparam int BUILD_NBANK_LSB = 8;
  localparam int BUILD_NPATH_LSB = 16;
  localparam int BUILD_MAX_ORDER_LSB = 20;
  localparam int BUILD_SMALL_LSB = 24;

  localparam logic [APB_ADDR_W-1:0] ENTRY_STRIDE = 12'h004;
  localparam logic [APB_ADDR_W-1:0] SAT_BLOCK_END = REG_SAT_COUNT + 12'(4 * NSAT);
  localparam int SAT_INDEX_W = $clog2(NSAT);
  localparam int SAT_LOW = 32;
  localparam int SRST_CNT_W = $clog2(SRST_CYCLES + 1);
  localparam int CAP_HIGH_W = CAP_WORD_W - 32;
  localparam int BANK_ENERGY_W = 24;

  function automatic logic [31:0] build_word();
    logic [31:0] word;
    word = '0;
    word[BUILD_NTAPS_LSB+:8] = 8'(NTAPS);
    word[BUILD_NBANK_LSB+:8] = 8'(NBANK);
    word[BUILD_NPATH_LSB+:4] = 4'(NPATH);
    word[BUILD_MAX_ORDER_LSB+:3] = 3'(MAX_ORDER_CODE);
    word[BUILD_SMALL_LSB] = BUILD_SMALL;
    return word;
  endfunction

  localparam logic [31:0] BUILD_VALUE = build_word();

  // Commit states
  localparam logic [1:0] COMMIT_IDLE = 2'd0;
  localparam logic [1:0] COMMIT_ARMED = 2'd1;
  localparam logic [1:0] COMMIT_APPLIED = 2'd2;

  // APB phases
  logic ready_r;
  logic cap_wait_r;
  logic decide;
  logic access;
  logic [APB_ADDR_W-1:0] offset;
  logic [31:0] wmask;
  logic [31:0] wbits;

  assign o_pready = ready_r & ~cap_wait_r & i_rst_n;
  assign decide = i_psel & (~i_penable | ~ready_r) & i_rst_n;
  assign access = i_psel & i_penable & o_pready;
  assign offset = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign wmask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign wbits = i_pwdata & wmask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Control and status state
  logic running_r;
  logic idle_r;
  logic restart_pending_r;
  logic capture_pending_r;
  logic snapshot_pending_r;
  logic srst_r;
  logic [SRST_CNT_W-1:0] srst_count_r;
  logic [1:0] commit_state_r;
  logic commit_at_r;
  logic commit_late_r;
  logic commit_arm_r;
  logic commit_off_target_r;
  symcnt_t commit_count_r;
  symcnt_t commit_done_r;
  symcnt_t action_count_r;
  logic [NIRQ-1:0] irq_status_r;
  logic [NIRQ-1:0] irq_enable_r;
  logic [1:0] lock_r;
  logic [31:0] rdata_r;
  logic error_r;

  // Tap window state
  logic [TAP_IDX_W-1:0] tap_index_r;
  logic [TAP_IDX_W-1:0] tap_index_nxt;
  logic [PATH_IDX_W-1:0] tap_path_r;
  logic [PATH_IDX_W-1:0] tap_path_nxt;
  logic tap_auto_r;
  logic tap_auto_nxt;
  tap_t tap_stage_re_r;
  tap_t tap_stage_im_r;
  tap_t tap_hold_im_r;
  tap_t tap_write_im;
  logic tap_refused;

  // Capture window state
  logic [CAP_ADDR_W-1:0] cap_index_r;
  logic cap_auto_r;
  logic cap_rd_r;
  logic [CAP_HIGH_W-1:0] cap_hold_hi_r;

  // Shadow and committed configuration
  logic shadow_hit;
  logic [31:0] shadow_rdata;
  logic shadow_write;
  logic commit_apply;
  cfg_t committed;

  hd_regs_shadow u_shadow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_addr (offset),
      .i_write(shadow_write),
      .i_wdata(i_pwdata),
      .i_wmask(wmask),
      .i_apply(commit_apply),
      .o_hit  (shadow_hit),
      .o_rdata(shadow_rdata),
      .o_cfg  (committed)
  );

  assign o_cfg = committed;

  // Saturation counters
  logic sat_hit;
  logic sat_read;
  logic [SAT_INDEX_W-1:0] sat_index;
  logic [NSAT-1:0] sat_clear;
  logic [CNT_W-1:0] sat_read_count;
  logic [NSAT-1:0] sat_nonzero;

  assign sat_hit   = (offset >= REG_SAT_COUNT) && (offset < SAT_BLOCK_END);
  assign sat_index = offset[2+:SAT_INDEX_W];

  // Steer the shared counter multiplexer with the top address bits only, which arrive early
  assign sat_read  = i_psel & (~i_penable | ~ready_r) & (offset[APB_ADDR_W-1-:2] == 2'b01);

  hd_regs_sat u_sat (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (i_sat),
      .i_clear  (sat_clear),
      .i_read   (sat_read),
      .i_index  (sat_index),
      .o_count  (sat_read_count),
      .o_nonzero(sat_nonzero)
  );

  // Register words
  logic [1:0] lock;
  logic [31:0] status_word;
  logic [31:0] commit_word;
  logic [31:0] tap_addr_word;
  logic [31:0] acq_status_word;
  logic [31:0] cap_addr_word;
  logic [BANK_IDX_W-1:0] energy_bank;
  logic [PATH_IDX_W-1:0] energy_path;

  assign lock = (NPOL > 1) ? i_status.lock : {1'b0, i_status.lock[POL_H]};
  assign energy_bank = tap_index_r[TAP_IDX_W-1-:BANK_IDX_W];
  assign energy_path = (NPATH > 1) ? tap_path_r : '0;

  always_comb begin
    status_word = '0;
    status_word[STATUS_RUNNING_LSB] = running_r;
    status_word[STATUS_IDLE_LSB] = idle_r;
    status_word[STATUS_SRST_BUSY_LSB] = srst_r;
    status_word[STATUS_RESTART_PENDING_LSB] = restart_pending_r;
    status_word[STATUS_CAPTURE_PENDING_LSB] = capture_pending_r;
    status_word[STATUS_SNAPSHOT_PENDING_LSB] = snapshot_pending_r;
    status_word[STATUS_LOCK_H_LSB] = lock[POL_H];
    status_word[STATUS_LOCK_V_LSB] = lock[POL_V];

    commit_word = '0;
    commit_word[COMMIT_AT_LSB] = commit_at_r;
    commit_word[COMMIT_PENDING_LSB] = (commit_state_r != COMMIT_IDLE);
    commit_word[COMMIT_TAGGED_LSB] = (commit_state_r == COMMIT_APPLIED);
    commit_word[COMMIT_LATE_LSB] = commit_late_r;

    tap_addr_word = '0;
    tap_addr_word[TAP_ADDR_INDEX_LSB+:TAP_IDX_W] = tap_index_r;
    tap_addr_word[TAP_ADDR_PATH_LSB+:PATH_IDX_W] = tap_path_r;
    tap_addr_word[TAP_ADDR_AUTO_INC_LSB] = tap_auto_r;

    acq_status_word = '0;
    acq_status_word[ACQ_STATUS_STATE_LSB+:4] = i_status.acq_state;
    acq_status_word[ACQ_STATUS_RESTARTS_LSB+:4] = i_status.acq_restarts;
    acq_status_word[ACQ_STATUS_LOCK_H_LSB] = lock[POL_H];
    acq_status_word[ACQ_STATUS_LOCK_V_LSB] = lock[POL_V];

    cap_addr_word = '0;
    cap_addr_word[CAP_ADDR_INDEX_LSB+:CAP_ADDR_W] = cap_index_r;
    cap_addr_word[CAP_ADDR_AUTO_INC_LSB] = cap_auto_r;
  end

  // Status of polarization p, zero for V in the small build
  function automatic logic [31:0] pol_word(input logic [31:0] value, input int pol);
    return (pol < NPOL) ? value : '0;
  endfunction

  // Trimmed banks of path q, zero for absent paths and banks
  function automatic logic [31:0] trim_word(input logic [NBANK-1:0] value, input int path);
    return (path < NPATH) ? 32'(value) : '0;
  endfunction

  // Address decode and read data
  logic mapped;
  logic writable;
  logic cap_data;
  logic commit_pending;
  logic error;
  logic [31:0] read_data;

  assign commit_pending = (commit_state_r != COMMIT_IDLE);
  assign tap_refused = running_r & ~committed.adapt.freeze[tap_path_r];
  assign cap_data = (offset == REG_CAP_DATA_LO) || (offset == REG_CAP_DATA_HI);

  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    read_data = '0;
    unique case (offset)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD: read_data = BUILD_VALUE;
      REG_CTRL: begin
        read_data[CTRL_IDLE] = idle_r;
        writable = 1'b1;
      end
      REG_STATUS: read_data = status_word;
      REG_COMMIT: begin
        read_data = commit_word;
        writable  = 1'b1;
      end
      REG_COMMIT_COUNT: begin
        read_data = commit_count_r;
        writable  = 1'b1;
      end
      REG_COMMIT_DONE: read_data = commit_done_r;
      REG_ACTION_COUNT: read_data = action_count_r;
      REG_SYMBOL_COUNT: read_data = i_slot_count;
      REG_IRQ_STATUS: begin
        read_data[NIRQ-1:0] = irq_status_r;
        writable = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        read_data[NIRQ-1:0] = irq_enable_r;
        writable = 1'b1;
      end
      REG_SAT_SUMMARY: read_data = sat_nonzero[SAT_LOW-1:0];
      REG_SAT_SUMMARY_HI: read_data = 32'(sat_nonzero[NSAT-1:SAT_LOW]);
      REG_AGC_GAIN: read_data = pol_word(32'(i_status.agc_gain[0]), 0);
      REG_AGC_GAIN + ENTRY_STRIDE: read_data = pol_word(32'(i_status.agc_gain[1]), 1);
      REG_IQ_GAIN: read_data = pol_word(32'(i_status.iq_gain[0]), 0);
      REG_IQ_GAIN + ENTRY_STRIDE: read_data = pol_word(32'(i_status.iq_gain[1]), 1);
      REG_IQ_PHASE: read_data = pol_word(32'(i_status.iq_phase[0]), 0);
      REG_IQ_PHASE + ENTRY_STRIDE: read_data = pol_word(32'(i_status.iq_phase[1]), 1);
      REG_IN_POWER: read_data = pol_word(32'(i_status.in_power[0]), 0);
      REG_IN_POWER + ENTRY_STRIDE: read_data = pol_word(32'(i_status.in_power[1]), 1);
      REG_TIM_INTEG: read_data = i_status.tim_integ;
      REG_TAP_ADDR: begin
        read_data = tap_addr_word;
        writable  = 1'b1;
      end
      REG_TAP_DATA_I: begin
        read_data = 32'(i_tap_rdata.re);
        writable  = 1'b1;
      end
      REG_TAP_DATA_Q: begin
        read_data = 32'(tap_hold_im_r);
        writable  = 1'b1;
      end
      REG_BANK_ENERGY:
      read_data = 32'(i_status.bank_energy[energy_path][energy_bank][BANK_ENERGY_W-1:0]);
      REG_CAR_FREQ: read_data = pol_word(32'(i_status.car_freq[0]), 0);
      REG_CAR_FREQ + ENTRY_STRIDE: read_data = pol_word(32'(i_status.car_freq[1]), 1);
      REG_CAR_PHASE: read_data = pol_word(32'(i_status.car_phase[0]), 0);
      REG_CAR_PHASE + ENTRY_STRIDE: read_data = pol_word(32'(i_status.car_phase[1]), 1);
      REG_ACQ_STATUS: read_data = acq_status_word;
      REG_ACQ_MSE: read_data = pol_word(32'(i_status.acq_mse[0]), 0);
      REG_ACQ_MSE + ENTRY_STRIDE: read_data = pol_word(32'(i_status.acq_mse[1]), 1);
      REG_ACQ_DISP: read_data = pol_word(32'(i_status.acq_disp[0]), 0);
      REG_ACQ_DISP + ENTRY_STRIDE: read_data = pol_word(32'(i_status.acq_disp[1]), 1);
      REG_MER: read_data = pol_word(32'(i_status.mer[0]), 0);
      REG_MER + ENTRY_STRIDE: read_data = pol_word(32'(i_status.mer[1]), 1);
      REG_MER_ERR: read_data = pol_word(i_status.mer_err[0], 0);
      REG_MER_ERR + ENTRY_STRIDE: read_data = pol_word(i_status.mer_err[1], 1);
      REG_MER_SIG: read_data = pol_word(i_status.mer_sig[0], 0);
      REG_MER_SIG + ENTRY_STRIDE: read_data = pol_word(i_status.mer_sig[1], 1);
      REG_CAP_ADDR: begin
        read_data = cap_addr_word;
        writable  = 1'b1;
      end
      REG_CAP_DATA_LO: read_data = '0;
      REG_CAP_DATA_HI: read_data = 32'(cap_hold_hi_r);
      REG_CAP_STATUS: read_data[CAP_STATUS_BUSY_LSB] = i_status.cap_busy;
      REG_TRIM_MASK: read_data = trim_word(i_status.trim[0][NBANK-1:0], 0);
      REG_TRIM_MASK + ENTRY_STRIDE: read_data = trim_word(i_status.trim[1][NBANK-1:0], 1);
      REG_TRIM_MASK + 2 * ENTRY_STRIDE: read_data = trim_word(i_status.trim[2][NBANK-1:0], 2);
      REG_TRIM_MASK + 3 * ENTRY_STRIDE: read_data = trim_word(i_status.trim[3][NBANK-1:0], 3);
      REG_OUT_LEVEL: read_data = pol_word(32'(i_status.out_level[0]), 0);
      REG_OUT_LEVEL + ENTRY_STRIDE: read_data = pol_word(32'(i_status.out_level[1]), 1);
      default: begin
        if (shadow_hit) begin
          read_data = shadow_rdata;
          writable  = 1'b1;
        end else if (sat_hit) begin
          read_data = sat_read_count;
          writable  = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Error response, decided in the setup phase
  always_comb begin
    error = ~mapped | (cap_data & i_status.cap_busy);
    if (i_pwrite) begin
      if (!writable) begin
        error = 1'b1;
      end
      if ((offset == REG_COMMIT || offset == REG_COMMIT_COUNT) && commit_pending) begin
        error = 1'b1;
      end
      if (offset == REG_TAP_DATA_Q && tap_refused) begin
        error = 1'b1;
      end
    end
  end

  // Start a capture word fetch in the setup phase of a CAP_DATA_LO read
  logic cap_fetch;

  assign cap_fetch = decide & ~i_pwrite & ~error & (offset == REG_CAP_DATA_LO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      error_r <= 1'b0;
    end else if (decide) begin
      rdata_r <= (i_pwrite || error) ? '0 : read_data;
      error_r <= error;
    end else if (i_cap_rvalid) begin
      rdata_r <= i_cap_rdata[31:0];
    end
  end

  assign o_prdata  = rdata_r;
  assign o_pslverr = error_r & access;

  // Write strobes of the access phase
  logic write;
  logic ctrl_write;
  logic commit_write;

  assign write = access & i_pwrite & ~error_r;
  assign ctrl_write = write && (offset == REG_CTRL);
  assign commit_write = write && (offset == REG_COMMIT);
  assign shadow_write = write & shadow_hit;

  always_comb begin
    sat_clear = '0;
    if (write && sat_hit && (i_pstrb != '0)) begin
      sat_clear[sat_index] = 1'b1;
    end
  end

  // Control actions
  logic start_request;
  logic stop_request;
  logic srst_request;
  logic restart_request;
  logic capture_request;
  logic snapshot_request;
  logic action_slot;
  logic restart_issue;
  logic capture_issue;
  logic snapshot_issue;
  logic srst_nxt;
  logic [SRST_CNT_W-1:0] srst_count_nxt;

  assign start_request = ctrl_write & wbits[CTRL_START];
  assign stop_request = ctrl_write & wbits[CTRL_STOP];
  assign srst_request = ctrl_write & wbits[CTRL_SRST];
  assign restart_request = ctrl_write & wbits[CTRL_RESTART];
  assign capture_request = ctrl_write & wbits[CTRL_CAPTURE];
  assign snapshot_request = ctrl_write & wbits[CTRL_SNAPSHOT];

  // Issue pending actions together at a slot start outside a software reset
  assign action_slot = i_slot_start & ~srst_r;
  assign restart_issue = restart_pending_r & action_slot;
  assign capture_issue = capture_pending_r & action_slot;
  assign snapshot_issue = snapshot_pending_r & action_slot;
  assign o_restart = restart_issue;
  assign o_capture = capture_issue;
  assign o_snapshot = snapshot_issue;

  always_comb begin
    srst_count_nxt = srst_count_r;
    if (srst_request) begin
      srst_count_nxt = SRST_CNT_W'(SRST_CYCLES);
    end else if (srst_count_r != '0) begin
      srst_count_nxt = srst_count_r - 1'b1;
    end
  end

  assign srst_nxt = (srst_count_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      idle_r <= 1'b0;
      restart_pending_r <= 1'b0;
      capture_pending_r <= 1'b0;
      snapshot_pending_r <= 1'b0;
      srst_count_r <= '0;
      srst_r <= 1'b0;
      action_count_r <= '0;
    end else begin
      if (srst_request || stop_request) begin
        running_r <= 1'b0;
      end else if (start_request) begin
        running_r <= 1'b1;
      end

      if (ctrl_write && wmask[CTRL_IDLE]) begin
        idle_r <= i_pwdata[CTRL_IDLE];
      end

      // Merge a request with a pending one of the same action
      if (restart_issue) begin
        restart_pending_r <= 1'b0;
      end else if (restart_request) begin
        restart_pending_r <= 1'b1;
      end

      if (capture_issue) begin
        capture_pending_r <= 1'b0;
      end else if (capture_request) begin
        capture_pending_r <= 1'b1;
      end

      if (snapshot_issue) begin
        snapshot_pending_r <= 1'b0;
      end else if (snapshot_request) begin
        snapshot_pending_r <= 1'b1;
      end

      if (restart_issue || capture_issue || snapshot_issue) begin
        action_count_r <= i_slot_count + 1'b1;
      end

      srst_count_r <= srst_count_nxt;
      srst_r <= srst_nxt;
    end
  end

  assign o_srst = srst_r;
  assign o_dp_rst_n = i_rst_n & ~srst_r;
  assign o_idle = idle_r;
  assign o_run = running_r;

  // Commit
  logic commit_request;
  logic commit_done;
  logic commit_late;
  logic [1:0] commit_state_nxt;
  logic commit_at_nxt;
  logic slot_last;
  logic next_negative;
  logic next_off_target;
  symcnt_t commit_distance;

  assign commit_request = commit_write & wbits[COMMIT_GO_LSB];
  assign commit_apply = commit_arm_r & i_slot_start;
  assign commit_late = commit_apply & commit_at_r & commit_off_target_r;

  // A software reset flushes the tagged symbol, so it completes an applied commit
  assign commit_done = ((commit_state_r == COMMIT_APPLIED) & i_tag_done)
                     | (srst_request & ((commit_state_r == COMMIT_APPLIED) | commit_apply));

  always_comb begin
    commit_state_nxt = commit_state_r;
    if (commit_request) begin
      commit_state_nxt = COMMIT_ARMED;
    end else if (commit_done) begin
      commit_state_nxt = COMMIT_IDLE;
    end else if (commit_apply) begin
      commit_state_nxt = COMMIT_APPLIED;
    end

    commit_at_nxt = commit_at_r;
    if (commit_write && wmask[COMMIT_AT_LSB]) begin
      commit_at_nxt = i_pwdata[COMMIT_AT_LSB];
    end
  end

  // Check the count of the next slot one cycle ahead, so the arm is a flop. The count steps at
  // the end of the last slot phase, so a slot that follows immediately has the shown count plus
  // one. COMMIT_COUNT cannot change while a commit is armed, because such writes are refused.
  assign slot_last = i_slot_valid & (i_slot_phase == 2'd3);
  assign commit_distance = i_slot_count - commit_count_r;
  assign next_negative = commit_distance[CNT_W-1] ^ (slot_last & (&commit_distance[CNT_W-2:0]));
  assign next_off_target = slot_last ? ~(&commit_distance) : (|commit_distance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_state_r <= COMMIT_IDLE;
      commit_at_r <= 1'b0;
      commit_late_r <= 1'b0;
      commit_count_r <= '0;
      commit_done_r <= '0;
      commit_arm_r <= 1'b0;
      commit_off_target_r <= 1'b0;
    end else begin
      commit_state_r <= commit_state_nxt;
      commit_at_r <= commit_at_nxt;
      commit_arm_r <= (commit_state_nxt == COMMIT_ARMED) & (~commit_at_nxt | ~next_negative)
                    & ~srst_nxt;
      commit_off_target_r <= next_off_target;

      if (write && offset == REG_COMMIT_COUNT) begin
        commit_count_r <= (commit_count_r & ~wmask) | wbits;
      end

      if (commit_request) begin
        commit_late_r <= 1'b0;
      end else if (commit_apply) begin
        commit_late_r <= commit_late;
      end

      if (commit_apply) begin
        commit_done_r <= i_slot_count;
      end
    end
  end

  assign o_commit_arm = commit_arm_r;

  // Interrupts
  logic [NIRQ-1:0] irq_set;
  logic [NIRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_OVF_H] = i_sat[OVF_OUT_H];
    irq_set[IRQ_OVF_V] = (NPOL > 1) & i_sat[OVF_OUT_V];
    irq_set[IRQ_COMMIT_DONE] = commit_done;
    irq_set[IRQ_COMMIT_LATE] = commit_late;
    irq_set[IRQ_LOCK] = |(lock & ~lock_r);
    irq_set[IRQ_LOSS] = |(~lock & lock_r);
    irq_set[IRQ_ACQ_FAIL] = i_hw_event.acq_fail;
    irq_set[IRQ_CAPTURE_DONE] = i_hw_event.capture_done;
    irq_set[IRQ_SNAPSHOT_DONE] = i_hw_event.snapshot_done;
    irq_set[IRQ_SAT] = |i_sat;

    irq_clear = '0;
    if (write && offset == REG_IRQ_STATUS) begin
      irq_clear = wbits[NIRQ-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      lock_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (write && offset == REG_IRQ_ENABLE) begin
        irq_enable_r <= (irq_enable_r & ~wmask[NIRQ-1:0]) | wbits[NIRQ-1:0];
      end
      lock_r <= lock;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // Tap window
  logic tap_addr_hit;
  logic tap_q_hit;
  logic [31:0] tap_addr_written;
  logic [TAP_IDX_W-1:0] tap_index_step;
  logic [PATH_IDX_W-1:0] tap_path_step;
  logic tap_we_r;
  logic tap_move_r;
  logic [TAP_IDX_W-1:0] tap_index_move_r;
  logic [PATH_IDX_W-1:0] tap_path_move_r;
  logic tap_auto_move_r;

  // Issue the tap write in the setup phase, so the address can move on in the access phase
  // and the next tap read already sees the new tap
  assign tap_write_im = (tap_stage_im_r & ~wmask[TAP_W-1:0]) | wbits[TAP_W-1:0];
  assign o_tap_we = decide & i_pwrite & (offset == REG_TAP_DATA_Q) & ~tap_refused & (i_pstrb != '0);
  assign o_tap_wdata = '{re: tap_stage_re_r, im: tap_write_im};

  // Prepare the next tap address in the setup phase. The APB signals are stable into the access
  // phase, which then only selects it, so the combinational address outputs stay short.
  assign tap_addr_hit = i_pwrite & ~error & (offset == REG_TAP_ADDR);
  assign tap_q_hit = (offset == REG_TAP_DATA_Q) & (~i_pwrite | (~error & (i_pstrb != '0)));
  assign tap_addr_written = (tap_addr_word & ~wmask) | wbits;
  assign tap_index_step = tap_index_r + 1'b1;

  always_comb begin
    tap_path_step = tap_path_r;
    if (tap_index_r == TAP_IDX_W'(NTAPS - 1)) begin
      tap_path_step = (tap_path_r == PATH_IDX_W'(NPATH - 1)) ? '0 : tap_path_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_move_r <= 1'b0;
      tap_index_move_r <= '0;
      tap_path_move_r <= '0;
      tap_auto_move_r <= 1'b0;
    end else if (decide) begin
      tap_move_r <= tap_addr_hit | (tap_auto_r & tap_q_hit);
      if (tap_addr_hit) begin
        tap_index_move_r <= tap_addr_written[TAP_ADDR_INDEX_LSB+:TAP_IDX_W];
        tap_path_move_r  <= (NPATH > 1) ? tap_addr_written[TAP_ADDR_PATH_LSB+:PATH_IDX_W] : '0;
        tap_auto_move_r  <= tap_addr_written[TAP_ADDR_AUTO_INC_LSB];
      end else begin
        tap_index_move_r <= tap_index_step;
        tap_path_move_r  <= tap_path_step;
        tap_auto_move_r  <= tap_auto_r;
      end
    end
  end

  // Move the address when the access phase completes
  always_comb begin
    tap_index_nxt = tap_index_r;
    tap_path_nxt  = tap_path_r;
    tap_auto_nxt  = tap_auto_r;
    if (access && tap_move_r) begin
      tap_index_nxt = tap_index_move_r;
      tap_path_nxt  = tap_path_move_r;
      tap_auto_nxt  = tap_auto_move_r;
    end
  end

  assign o_tap_idx  = tap_index_nxt;
  assign o_tap_path = (NPATH > 1) ? tap_path_nxt : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_index_r <= '0;
      tap_path_r <= '0;
      tap_auto_r <= 1'b0;
      tap_stage_re_r <= '0;
      tap_stage_im_r <= '0;
      tap_we_r <= 1'b0;
      tap_hold_im_r <= '0;
    end else begin
      tap_index_r <= tap_index_nxt;
      tap_path_r  <= tap_path_nxt;
      tap_auto_r  <= tap_auto_nxt;

      if (write && offset == REG_TAP_DATA_I) begin
        tap_stage_re_r <= (tap_stage_re_r & ~wmask[TAP_W-1:0]) | wbits[TAP_W-1:0];
      end

      // Stage the written imaginary part in the access phase, where the APB data are still
      // stable, so that no flop enable hangs on the combinational o_tap_we port
      tap_we_r <= o_tap_we;
      if (tap_we_r) begin
        tap_stage_im_r <= tap_write_im;
      end

      // Keep the imaginary part of the pair whose real part is being read
      if (decide && !i_pwrite && offset == REG_TAP_DATA_I) begin
        tap_hold_im_r <= i_tap_rdata.im;
      end
    end
  end

  // Capture window
  logic [31:0] cap_addr_written;

  assign cap_addr_written = (cap_addr_word & ~wmask) | wbits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_index_r <= '0;
      cap_auto_r <= 1'b0;
      cap_rd_r <= 1'b0;
      cap_wait_r <= 1'b0;
      cap_hold_hi_r <= '0;
    end else begin
      if (write && offset == REG_CAP_ADDR) begin
        cap_index_r <= cap_addr_written[CAP_ADDR_INDEX_LSB+:CAP_ADDR_W];
        cap_auto_r  <= cap_addr_written[CAP_ADDR_AUTO_INC_LSB];
      end else if (access && !i_pwrite && !error_r && offset == REG_CAP_DATA_HI && cap_auto_r) begin
        cap_index_r <= cap_index_r + 1'b1;
      end

      // Hold PREADY low from the access phase until the word arrives
      cap_rd_r <= cap_fetch;
      if (cap_fetch) begin
        cap_wait_r <= 1'b1;
      end else if (i_cap_rvalid) begin
        cap_wait_r <= 1'b0;
      end

      if (i_cap_rvalid) begin
        cap_hold_hi_r <= i_cap_rdata[CAP_WORD_W-1:32];
      end
    end
  end

  assign o_cap_rd   = cap_rd_r;
  assign o_cap_addr = cap_index_r;

  // Inputs read only in part
  logic unused;
  assign unused = ^{i_pprot, i_paddr[1:0]};

  // Bank energies and trim masks above the build size
  logic unused_status;
  assign unused_status = ^{i_status.trim, i_status.bank_energy};

`ifndef SYNTHESIS
  // Previous cycle, kept explicitly for the checks
  logic [SRST_CYCLES-1:0] srst_history_r;
  logic [NIRQ-1:0] irq_set_prev_r;
  logic setup_prev_r;
  logic [APB_ADDR_W-1:0] paddr_prev_r;
  logic pwrite_prev_r;
  logic [2:0] cap_wait_cycles_r;
  symcnt_t slot_distance;
  logic slot_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_history_r <= '0;
      irq_set_prev_r <= '0;
      setup_prev_r <= 1'b0;
      cap_wait_cycles_r <= '0;
    end else begin
      srst_history_r <= {srst_history_r[SRST_CYCLES-2:0], srst_request};
      irq_set_prev_r <= irq_set;
      setup_prev_r <= i_psel && !i_penable;
      cap_wait_cycles_r <= cap_wait_r ? cap_wait_cycles_r + 1'b1 : '0;
    end
    paddr_prev_r  <= i_paddr;
    pwrite_prev_r <= i_pwrite;
  end

  // Due check of the shown count, as the arm would compute it in the slot itself
  assign slot_distance = i_slot_count - commit_count_r;
  assign slot_due = (commit_state_r == COMMIT_ARMED) && (!commit_at_r || !slot_distance[CNT_W-1])
                 && !srst_r;

  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_dp_reset_hard :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_dp_rst_n);

  a_srst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srst == (srst_history_r != '0));

  a_srst_dp_reset :
  assert property (@(posedge i_clk) o_srst |-> !o_dp_rst_n);

  a_pslverr_access :
  assert property (@(posedge i_clk) o_pslverr |-> (i_psel && i_penable && o_pready));

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_prev_r |-> (i_psel && i_penable && i_paddr == paddr_prev_r && i_pwrite == pwrite_prev_r));

  a_commit_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_state_r != 2'd3);

  a_commit_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_request |-> (commit_state_r == COMMIT_IDLE));

  a_commit_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_apply |-> (commit_state_r == COMMIT_ARMED) && i_slot_start);

  a_commit_arm_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_state_r != COMMIT_ARMED) |-> !o_commit_arm);

  a_commit_arm_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_start |-> o_commit_arm == slot_due);

  a_commit_late_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_apply |-> commit_late == (commit_at_r && slot_distance != '0));

  a_restart_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart |-> i_slot_start && !o_srst);

  a_capture_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture |-> i_slot_start && !o_srst);

  a_snapshot_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snapshot |-> i_slot_start && !o_srst);

  a_cap_rd_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cap_rd |-> i_psel && i_penable && !i_pwrite && offset == REG_CAP_DATA_LO && cap_wait_r);

  a_cap_rvalid_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_rvalid |-> cap_wait_r && !o_cap_rd);

  a_cap_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_wait_cycles_r <= 3'd5);

  a_tap_write_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we |-> (!running_r || committed.adapt.freeze[o_tap_path]));

  a_tap_write_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_we |-> decide && i_pwrite);

  a_tap_stage_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_we_r |-> access && i_pwrite);

  a_tap_move_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> tap_move_r == ((i_pwrite && !error_r && offset == REG_TAP_ADDR)
                          || (tap_auto_r && offset == REG_TAP_DATA_Q
                              && (!i_pwrite || (!error_r && i_pstrb != '0)))));

  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (irq_status_r & irq_set_prev_r) == irq_set_prev_r);

  if (NPATH == 1) begin : g_small_checks
    a_tap_path_small :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_path == '0);
  end
`endif

endmodule
