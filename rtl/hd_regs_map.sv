// Register map decode and read data

module hd_regs_map
  import hd_pkg::*;
(
    input  logic    [ APB_ADDR_W-1:0] i_offset,
    input  logic                      i_pwrite,
    input  status_t                   i_status,
    input  logic    [            1:0] i_lock,
    input  logic                      i_running,
    input  logic                      i_idle,
    input  logic                      i_srst,
    input  logic                      i_restart_pending,
    input  logic                      i_capture_pending,
    input  logic                      i_snapshot_pending,
    input  symcnt_t                   i_action_count,
    input  symcnt_t                   i_slot_count,
    input  logic    [           31:0] i_commit_word,
    input  symcnt_t                   i_commit_count,
    input  symcnt_t                   i_commit_done,
    input  logic                      i_commit_pending,
    input  logic    [       NIRQ-1:0] i_irq_status,
    input  logic    [       NIRQ-1:0] i_irq_enable,
    input  logic    [       NSAT-1:0] i_sat_nonzero,
    input  logic                      i_sat_hit,
    input  logic    [      CNT_W-1:0] i_sat_count,
    input  logic                      i_shadow_hit,
    input  logic    [           31:0] i_shadow_rdata,
    input  logic                      i_dfe_hit,
    input  logic    [           31:0] i_dfe_rdata,
    input  logic    [           31:0] i_tap_addr_word,
    input  logic    [ BANK_IDX_W-1:0] i_tap_bank,
    input  logic    [ TAP_PATH_W-1:0] i_tap_path,
    input  tap_t                      i_tap_hold_im,
    input  logic                      i_tap_refused,
    input  logic    [           31:0] i_cap_addr_word,
    input  logic    [CAP_WORD_W-33:0] i_cap_hold_hi,
    output logic    [           31:0] o_rdata,
    output logic                      o_error
);

  // STATUS, ACQ_STATUS, CAP_STATUS and BUILD fields
  localparam int STATUS_RUNNING_LSB = 0;
  localparam int STATUS_IDLE_LSB = 1;
  localparam int STATUS_SRST_BUSY_LSB = 2;
  localparam int STATUS_RESTART_PENDING_LSB = 3;
  localparam int STATUS_CAPTURE_PENDING_LSB = 4;
  localparam int STATUS_SNAPSHOT_PENDING_LSB = 5;
  localparam int STATUS_LOCK_H_LSB = 8;
  localparam int STATUS_LOCK_V_LSB = 9;

  localparam int ACQ_STATUS_STATE_LSB = 0;
  localparam int ACQ_STATUS_RESTARTS_LSB = 8;
  localparam int ACQ_STATUS_LOCK_H_LSB = 16;
  localparam int ACQ_STATUS_LOCK_V_LSB = 17;

  localparam int CAP_STATUS_BUSY_LSB = 0;

  localparam int DFE_STATUS_MODE_H_LSB = 0;
  localparam int DFE_STATUS_MODE_V_LSB = 2;
  localparam int DFE_STATUS_FALLBACK_H_LSB = 4;
  localparam int DFE_STATUS_FALLBACK_V_LSB = 5;
  localparam int DFE_STATUS_TRIPS_H_LSB = 8;
  localparam int DFE_STATUS_TRIPS_V_LSB = 12;

  localparam int BUILD_NTAPS_LSB = 0;
  localparam int BUILD_NBANK_LSB = 8;
  localparam int BUILD_NPATH_LSB = 16;
  localparam int BUILD_MAX_ORDER_LSB = 20;
  localparam int BUILD_SMALL_LSB = 24;

  localparam logic [APB_ADDR_W-1:0] ENTRY_STRIDE = 12'h004;
  localparam int SAT_LOW = 32;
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

  // Status of polarization p, zero for V in the small build
  function automatic logic [31:0] pol_word(input logic [31:0] value, input int pol);
    return (pol < NPOL) ? value : '0;
  endfunction

  // Trimmed banks of path q, zero for absent paths and banks
  function automatic logic [31:0] trim_word(input logic [NBANK-1:0] value, input int path);
    return (path < NPATH) ? 32'(value) : '0;
  endfunction

  // Status words
  logic [31:0] status_word;
  logic [31:0] acq_status_word;
  logic [31:0] dfe_status_word;
  logic [31:0] energy_word;
  logic [PATH_IDX_W-1:0] energy_path;

  // Bank energy of the addressed equalizer path, zero for the feedback paths
  assign energy_path = (NPATH > 1) ? i_tap_path[PATH_IDX_W-1:0] : '0;
  assign energy_word = i_tap_path[TAP_PATH_W-1] ? '0
      : 32'(i_status.bank_energy[energy_path][i_tap_bank][BANK_ENERGY_W-1:0]);

  always_comb begin
    status_word = '0;
    status_word[STATUS_RUNNING_LSB] = i_running;
    status_word[STATUS_IDLE_LSB] = i_idle;
    status_word[STATUS_SRST_BUSY_LSB] = i_srst;
    status_word[STATUS_RESTART_PENDING_LSB] = i_restart_pending;
    status_word[STATUS_CAPTURE_PENDING_LSB] = i_capture_pending;
    status_word[STATUS_SNAPSHOT_PENDING_LSB] = i_snapshot_pending;
    status_word[STATUS_LOCK_H_LSB] = i_lock[POL_H];
    status_word[STATUS_LOCK_V_LSB] = i_lock[POL_V];

    acq_status_word = '0;
    acq_status_word[ACQ_STATUS_STATE_LSB+:4] = i_status.acq_state;
    acq_status_word[ACQ_STATUS_RESTARTS_LSB+:4] = i_status.acq_restarts;
    acq_status_word[ACQ_STATUS_LOCK_H_LSB] = i_lock[POL_H];
    acq_status_word[ACQ_STATUS_LOCK_V_LSB] = i_lock[POL_V];

    dfe_status_word = '0;
    for (int pol = 0; pol < NPOL; pol++) begin
      dfe_status_word[(pol == POL_H ? DFE_STATUS_MODE_H_LSB : DFE_STATUS_MODE_V_LSB)+:2] =
          i_status.dfe_mode[pol];
      dfe_status_word[pol == POL_H ? DFE_STATUS_FALLBACK_H_LSB : DFE_STATUS_FALLBACK_V_LSB] =
          i_status.dfe_fallback[pol];
      dfe_status_word[(pol == POL_H ? DFE_STATUS_TRIPS_H_LSB : DFE_STATUS_TRIPS_V_LSB)+:4] =
          i_status.dfe_trips[pol];
    end
  end

  // Read data and access rights by address
  logic mapped;
  logic writable;
  logic cap_data;
  logic [31:0] read_data;

  assign cap_data = (i_offset == REG_CAP_DATA_LO) || (i_offset == REG_CAP_DATA_HI);

  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    read_data = '0;
    unique case (i_offset)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD: read_data = BUILD_VALUE;
      REG_CTRL: begin
        read_data[CTRL_IDLE] = i_idle;
        writable = 1'b1;
      end
      REG_STATUS: read_data = status_word;
      REG_COMMIT: begin
        read_data = i_commit_word;
        writable  = 1'b1;
      end
      REG_COMMIT_COUNT: begin
        read_data = i_commit_count;
        writable  = 1'b1;
      end
      REG_COMMIT_DONE: read_data = i_commit_done;
      REG_ACTION_COUNT: read_data = i_action_count;
      REG_SYMBOL_COUNT: read_data = i_slot_count;
      REG_IRQ_STATUS: begin
        read_data[NIRQ-1:0] = i_irq_status;
        writable = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        read_data[NIRQ-1:0] = i_irq_enable;
        writable = 1'b1;
      end
      REG_SAT_SUMMARY: read_data = i_sat_nonzero[SAT_LOW-1:0];
      REG_SAT_SUMMARY_HI: read_data = 32'(i_sat_nonzero[NSAT-1:SAT_LOW]);
      REG_AGC_GAIN: read_data = pol_word(32'(i_status.agc_gain[0]), 0);
      REG_AGC_GAIN + ENTRY_STRIDE: read_data = pol_word(32'(i_status.agc_gain[1]), 1);
      REG_IQ_GAIN: read_data = pol_word(32'(i_status.iq_gain[0]), 0);
      REG_IQ_GAIN + ENTRY_STRIDE: read_data = pol_word(32'(i_status.iq_gain[1]), 1);
      REG_IQ_PHASE: read_data = pol_word(32'(i_status.iq_phase[0]), 0);
      REG_IQ_PHASE + ENTRY_STRIDE: read_data = pol_word(32'(i_status.iq_phase[1]), 1);
      REG_AGC_POWER: read_data = pol_word(32'(i_status.agc_power[0]), 0);
      REG_AGC_POWER + ENTRY_STRIDE: read_data = pol_word(32'(i_status.agc_power[1]), 1);
      REG_TIM_INTEG: read_data = i_status.tim_integ;
      REG_TAP_ADDR: begin
        read_data = i_tap_addr_word;
        writable  = 1'b1;
      end
      REG_TAP_DATA_I: writable = 1'b1;
      REG_TAP_DATA_Q: begin
        read_data = 32'(i_tap_hold_im);
        writable  = 1'b1;
      end
      REG_BANK_ENERGY: read_data = energy_word;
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
        read_data = i_cap_addr_word;
        writable  = 1'b1;
      end
      REG_CAP_DATA_LO: read_data = '0;
      REG_CAP_DATA_HI: read_data = 32'(i_cap_hold_hi);
      REG_CAP_STATUS: read_data[CAP_STATUS_BUSY_LSB] = i_status.cap_busy;
      REG_TRIM_MASK: read_data = trim_word(i_status.trim[0][NBANK-1:0], 0);
      REG_TRIM_MASK + ENTRY_STRIDE: read_data = trim_word(i_status.trim[1][NBANK-1:0], 1);
      REG_TRIM_MASK + 2 * ENTRY_STRIDE: read_data = trim_word(i_status.trim[2][NBANK-1:0], 2);
      REG_TRIM_MASK + 3 * ENTRY_STRIDE: read_data = trim_word(i_status.trim[3][NBANK-1:0], 3);
      REG_OUT_LEVEL: read_data = pol_word(32'(i_status.out_level[0]), 0);
      REG_OUT_LEVEL + ENTRY_STRIDE: read_data = pol_word(32'(i_status.out_level[1]), 1);
      REG_DFE_STATUS: read_data = dfe_status_word;
      default: begin
        if (i_shadow_hit) begin
          read_data = i_shadow_rdata;
          writable  = 1'b1;
        end else if (i_dfe_hit) begin
          read_data = i_dfe_rdata;
          writable  = 1'b1;
        end else if (i_sat_hit) begin
          read_data = i_sat_count;
          writable  = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Refuse reads that fetch from the datapath while the software reset holds it. The tap write
  // of TAP_DATA_Q is refused through i_tap_refused.
  logic srst_refused;

  assign srst_refused = i_srst & ~i_pwrite & (cap_data | (i_offset == REG_TAP_DATA_I));

  // Error response, decided in the setup phase
  always_comb begin
    o_error = ~mapped | (cap_data & i_status.cap_busy) | srst_refused;
    if (i_pwrite) begin
      if (!writable) begin
        o_error = 1'b1;
      end
      if ((i_offset == REG_COMMIT || i_offset == REG_COMMIT_COUNT) && i_commit_pending) begin
        o_error = 1'b1;
      end
      if (i_offset == REG_TAP_DATA_Q && i_tap_refused) begin
        o_error = 1'b1;
      end
    end
  end

  assign o_rdata = read_data;

  // Bank energies and trim masks above the build size, and the lock taken from i_lock
  logic unused_status;
  assign unused_status = ^{
    i_status.trim,
    i_status.bank_energy,
    i_status.lock,
    i_status.dfe_mode,
    i_status.dfe_fallback,
    i_status.dfe_trips
  };

endmodule
