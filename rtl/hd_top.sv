// Hoima-DEMOD top level

module hd_top
  import hd_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_test_en,

    input  logic [NPOL-1:0]                     i_s_axis_tvalid,
    input  logic [NPOL-1:0][S_TDATA_W-1:0]      i_s_axis_tdata,

    output logic [NPOL-1:0]                     o_m_axis_tvalid,
    input  logic [NPOL-1:0]                     i_m_axis_tready,
    output logic [NPOL-1:0][M_TDATA_W-1:0]      o_m_axis_tdata,
    output logic [NPOL-1:0][M_TUSER_W-1:0]      o_m_axis_tuser,

    input  logic                                i_psel,
    input  logic                                i_penable,
    input  logic                                i_pwrite,
    input  logic [APB_ADDR_W-1:0]               i_paddr,
    input  logic [31:0]                         i_pwdata,
    input  logic [3:0]                          i_pstrb,
    input  logic [2:0]                          i_pprot,
    output logic                                o_pready,
    output logic [31:0]                         o_prdata,
    output logic                                o_pslverr,

    output logic                                o_irq
);

  // Control and configuration
  logic dp_rst_n;
  logic srst;
  logic idle;
  cfg_t cfg;
  status_t status;
  logic [NSAT-1:0] sat;
  logic commit_arm;
  logic tag_done;
  logic restart;
  logic run;
  logic capture;
  logic snapshot;
  hw_event_t hw_event;

  // Host capture access
  logic cap_rd;
  logic [CAP_ADDR_W-1:0] cap_addr;
  logic [CAP_WORD_W-1:0] cap_rdata;
  logic cap_rvalid;

  // Host tap access
  logic tap_we;
  logic dfe_tap_we;
  logic [TAP_PATH_W-1:0] tap_path;
  logic [TAP_IDX_W-1:0] tap_idx;
  ctap_t tap_wdata;
  ctap_t tap_rdata;
  ctap_t dfe_tap_rdata;

  // Clock enables
  logic en_front;
  logic en_timing;
  logic en_feq;
  logic en_adapt;
  logic en_carrier;
  logic en_dfe;
  logic en_slicer;
  logic en_out;
  logic en_acq;
  logic en_mon;
  logic [NPATH-1:0][NBANK-1:0] bank_en;
  logic src_open;
  logic feq_strobe;

  // Monitor
  logic cap_busy;
  logic snap_hold;
  logic [NPOL-1:0][MER_W-1:0] mer;
  logic [NPOL-1:0][MER_MEAN_W-1:0] mer_err;
  logic [NPOL-1:0][MER_MEAN_W-1:0] mer_sig;
  logic [NPOL-1:0] sat_mer;

  // Sample-rate datapath
  logic [NPOL-1:0] front_valid;
  cplx_t [NPOL-1:0] front_data;
  logic [NPOL-1:0][15:0] agc_gain;
  logic [NPOL-1:0][15:0] iq_gain;
  logic [NPOL-1:0][15:0] iq_phase;
  logic [NPOL-1:0][25:0] agc_power;
  logic [NPOL-1:0] sat_dc;
  logic [NPOL-1:0] sat_iq;
  logic [NPOL-1:0] sat_agc;
  logic [NPOL-1:0] in_gap;

  logic hs_strobe;
  logic hs_last;
  cplx_t [NPOL-1:0] hs_data;
  logic [31:0] tim_integ;
  logic sat_nco;
  logic sat_tim_loop;
  logic [NPOL-1:0] sat_farrow;

  // Symbol-rate datapath
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;
  ctap_t [NPATH-1:0][NBANK-1:0] phase_taps;
  logic slot_start;
  logic slot_valid;
  logic [1:0] slot_phase;
  symcnt_t slot_count;
  cplx_t [NPOL-1:0][NBANK-1:0] reg_x;
  logic eq_valid;
  cplx_t [NPOL-1:0] eq_y;
  meta_t eq_meta;
  logic [NPOL-1:0] sat_feq;
  logic [NPATH-1:0] sat_tap;
  logic [NPOL-1:0] sat_upd_err;
  logic [NPATH-1:0][NBANK-1:0][ENERGY_W-1:0] bank_energy;

  // Sequencer, monitor and trimming nets of the adaptation
  eq_mode_e eq_mode;
  logic acq_track;
  logic acq_restart;
  logic [TAP_IDX_W-1:0] acq_restart_center;
  init_mode_e acq_restart_init;
  acq_gain_t [NPOL-1:0] acq_restart_gain;
  logic [NPOL-1:0] acq_restart_keep;
  logic [NPATH-1:0][NBANK-1:0] trim;

  logic rot_valid;
  cplx_t [NPOL-1:0] rot_z;
  meta_t rot_meta;
  logic err_valid;
  cplx_t [NPOL-1:0] err;
  meta_t err_meta;
  logic cma_src_valid;
  cplx_t [NPOL-1:0] cma_src;
  meta_t cma_src_meta;
  logic [1:0][23:0] car_freq;
  logic [1:0][15:0] car_phase;
  logic [NPOL-1:0] sat_rot;
  logic [NPOL-1:0] sat_car_loop;
  logic [NPOL-1:0] sat_car_err;
  logic [NPOL-1:0] sat_car_fd;
  logic [NPOL-1:0] sat_car_fe;
  logic car_fd_mode;
  car_fe_ctl_t car_fe_ctl;
  car_set_e car_set;
  step_t acq_step_cma;
  cfg_adapt_t adapt_cfg;

  // Decision feedback
  logic dfe_valid;
  cplx_t [NPOL-1:0] dfe_z;
  meta_t dfe_meta;
  logic [NPOL-1:0] dfe_on;
  ctap_t [NPOL-1:0][DFE_TAPS-1:0] dfe_taps;
  dfe_mode_e [NPOL-1:0] dfe_mode;
  logic [NPOL-1:0] dfe_fallback;
  logic [NPOL-1:0][3:0] dfe_trips;
  logic [NPOL-1:0] dfe_guard_trip;
  logic [NPOL-1:0] dfe_guard_loss;
  logic [NPOL-1:0] sat_dfe;
  logic [NPOL-1:0] sat_dfe_tap;

  logic dec_valid;
  cplx_t [NPOL-1:0] dec;
  cplx_t [NPOL-1:0] dec_err;
  meta_t dec_meta;
  logic llr_valid;
  llr_t [NPOL-1:0][NLLR-1:0] llr;
  order_t llr_order;
  meta_t llr_meta;
  logic [NPOL-1:0] sat_llr;
  logic [NPOL-1:0] sat_dec_err;

  // Acquisition sequencer
  logic [NPOL-1:0] acq_lock;
  logic [NPOL-1:0] acq_lock_slot;
  logic [NPOL-1:0][PWR_METRIC_W-1:0] acq_mse;
  logic acq_mse_valid;
  logic [NPOL-1:0][23:0] acq_disp;
  acq_state_e acq_state;
  logic [3:0] acq_restarts;
  logic acq_fail;
  logic [NPOL-1:0] sat_acq;

  logic [NPOL-1:0] overflow;
  logic [NPOL-1:0] out_tag_done;
  logic [NPOL-1:0][OUT_ADDR_W:0] out_level;

  // Register block
  hd_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq),
      .o_dp_rst_n  (dp_rst_n),
      .o_srst      (srst),
      .o_idle      (idle),
      .o_run       (run),
      .o_cfg       (cfg),
      .i_slot_start(slot_start),
      .i_slot_valid(slot_valid),
      .i_slot_phase(slot_phase),
      .i_slot_count(slot_count),
      .o_commit_arm(commit_arm),
      .i_tag_done  (tag_done),
      .o_restart   (restart),
      .o_capture   (capture),
      .o_snapshot  (snapshot),
      .i_status    (status),
      .i_hw_event  (hw_event),
      .i_sat       (sat),
      .o_tap_we       (tap_we),
      .o_dfe_tap_we   (dfe_tap_we),
      .o_tap_path     (tap_path),
      .o_tap_idx      (tap_idx),
      .o_tap_wdata    (tap_wdata),
      .i_tap_rdata    (tap_rdata),
      .i_dfe_tap_rdata(dfe_tap_rdata),
      .o_cap_rd    (cap_rd),
      .o_cap_addr  (cap_addr),
      .i_cap_rdata (cap_rdata),
      .i_cap_rvalid(cap_rvalid)
  );

  // Clock enables, idle mode and trimming
  hd_pwr u_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_cfg           (cfg.pwr),
      .i_idle          (idle),
      .i_hs_strobe     (hs_strobe),
      .i_hs_last       (hs_last),
      .o_src_open      (src_open),
      .i_slot_valid    (slot_valid),
      .i_slot_phase    (slot_phase),
      .i_slot_count_lsb(slot_count[TRIM_ALIGN_W-1:0]),
      .i_eq_valid      (eq_valid),
      .i_rot_valid     (rot_valid),
      .i_dfe_valid     (dfe_valid),
      .i_dec_valid     (dec_valid),
      .i_err_valid     (err_valid),
      .i_llr_valid     (llr_valid),
      .i_track         (acq_track),
      .i_mse           (acq_mse),
      .i_mse_valid     (acq_mse_valid),
      .i_restart       (acq_restart),
      .i_restart_bank  (acq_restart_center[TAP_IDX_W-1:2]),
      .i_bank_energy   (bank_energy),
      .o_en_front      (en_front),
      .o_en_timing     (en_timing),
      .o_en_feq        (en_feq),
      .o_en_adapt      (en_adapt),
      .o_en_carrier    (en_carrier),
      .o_en_dfe        (en_dfe),
      .o_en_slicer     (en_slicer),
      .o_en_acq        (en_acq),
      .o_en_mon        (en_mon),
      .o_en_out        (en_out),
      .o_bank_en       (bank_en),
      .o_trim          (trim)
  );

  // Gate the strobes into the equalizer staging
  assign feq_strobe = hs_strobe & src_open;

  // Front end, one per polarization
  for (genvar p = 0; p < NPOL; p++) begin : g_front
    hd_front u_front (
        .i_clk     (i_clk),
        .i_rst_n   (dp_rst_n),
        .i_test_en (i_test_en),
        .i_en      (en_front),
        .i_cfg     (cfg.front),
        .i_track   (acq_track),
        .i_valid   (i_s_axis_tvalid[p]),
        .i_re      (i_s_axis_tdata[p][IN_W-1:0]),
        .i_im      (i_s_axis_tdata[p][16+IN_W-1:16]),
        .o_valid   (front_valid[p]),
        .o_data    (front_data[p]),
        .o_agc_gain(agc_gain[p]),
        .o_iq_gain (iq_gain[p]),
        .o_iq_phase(iq_phase[p]),
        .o_power   (agc_power[p]),
        .o_sat_dc  (sat_dc[p]),
        .o_sat_iq  (sat_iq[p]),
        .o_sat_agc (sat_agc[p]),
        .o_in_gap  (in_gap[p])
    );
  end

  // Timing recovery
  hd_timing u_timing (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_test_en   (i_test_en),
      .i_en        (en_timing),
      .i_cfg       (cfg.timing),
      .i_track     (acq_track),
      .i_valid     (front_valid[0]),
      .i_data      (front_data),
      .o_strobe    (hs_strobe),
      .o_last      (hs_last),
      .o_data      (hs_data),
      .o_integ     (tim_integ),
      .o_sat_nco   (sat_nco),
      .o_sat_loop  (sat_tim_loop),
      .o_sat_farrow(sat_farrow)
  );

  // Equalizer filter
  hd_feq u_feq (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_test_en   (i_test_en),
      .i_en        (en_feq),
      .i_bank_en   (bank_en),
      .i_hs_strobe (feq_strobe),
      .i_hs_last   (hs_last),
      .i_hs_data   (hs_data),
      .i_taps      (taps),
      .o_phase_taps(phase_taps),
      .i_commit_arm(commit_arm),
      .o_slot_start(slot_start),
      .o_slot_valid(slot_valid),
      .o_slot_phase(slot_phase),
      .o_slot_count(slot_count),
      .o_reg_x     (reg_x),
      .o_valid     (eq_valid),
      .o_y         (eq_y),
      .o_meta      (eq_meta),
      .o_sat       (sat_feq)
  );


  // Take the CMA step of the sequencer's gear
  always_comb begin
    adapt_cfg = cfg.adapt;
    adapt_cfg.step_cma = acq_step_cma;
  end

  // Tap store and adaptation
  // The engine and the sequencer take the source of the CMA term from the carrier unit, five cycles
  // ahead of the derotated error of the same symbol
  hd_adapt u_adapt (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_test_en       (i_test_en),
      .i_en            (en_adapt),
      .i_bank_en       (bank_en),
      .i_cfg           (adapt_cfg),
      .i_order         (cfg.slicer.order),
      .i_mode          (eq_mode),
      .i_track         (acq_track),
      .i_trim          (trim),
      .i_phase_taps    (phase_taps),
      .i_snap_hold     (snap_hold),
      .i_slot_start    (slot_start),
      .i_slot_valid    (slot_valid),
      .i_slot_phase    (slot_phase),
      .i_slot_count    (slot_count),
      .i_reg_x         (reg_x),
      .i_y_valid       (cma_src_valid),
      .i_y             (cma_src),
      .i_y_meta        (cma_src_meta),
      .i_err_valid     (err_valid),
      .i_err           (err),
      .i_err_meta      (err_meta),
      .i_restart       (acq_restart),
      .i_restart_center(acq_restart_center),
      .i_restart_init  (acq_restart_init),
      .i_restart_gain  (acq_restart_gain),
      .i_tap_we        (tap_we),
      .i_tap_path      (tap_path[PATH_IDX_W-1:0]),
      .i_tap_idx       (tap_idx),
      .i_tap_wdata     (tap_wdata),
      .o_tap_rdata     (tap_rdata),
      .o_taps          (taps),
      .o_bank_energy   (bank_energy),
      .o_sat           (sat_tap),
      .o_sat_err       (sat_upd_err)
  );

  // Carrier recovery
  // Delay the carrier's queue push by the section latency, so that it takes the DD detector output
  // of its own symbol
  hd_carrier #(
      .DEC_DELAY(DFE_LATENCY)
  ) u_carrier (
      .i_clk         (i_clk),
      .i_rst_n       (dp_rst_n),
      .i_test_en     (i_test_en),
      .i_en          (en_carrier),
      .i_cfg         (cfg.carrier),
      .i_order       (cfg.slicer.order),
      .i_slot_start  (slot_start),
      .i_slot_count  (slot_count),
      .i_fd_mode     (car_fd_mode),
      .i_car_set     (car_set),
      .i_fe_ctl      (car_fe_ctl),
      .i_restart     (acq_restart),
      .i_restart_keep(acq_restart_keep),
      .i_cma_y       (cfg.adapt.cma_y),
      .i_valid       (eq_valid),
      .i_y           (eq_y),
      .i_meta        (eq_meta),
      .o_valid       (rot_valid),
      .o_z           (rot_z),
      .o_meta        (rot_meta),
      .i_dfe_valid   (dfe_valid),
      .i_dfe_z       (dfe_z),
      .i_dfe_on      (dfe_on),
      .i_dfe_meta    (dfe_meta),
      .i_dec_valid   (dec_valid),
      .i_dec         (dec),
      .i_dec_err     (dec_err),
      .i_dec_meta    (dec_meta),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_err_meta    (err_meta),
      .o_src_valid   (cma_src_valid),
      .o_src         (cma_src),
      .o_src_meta    (cma_src_meta),
      .o_freq        (car_freq),
      .o_phase       (car_phase),
      .o_sat_rot     (sat_rot),
      .o_sat_loop    (sat_car_loop),
      .o_sat_err     (sat_car_err),
      .o_sat_fd      (sat_car_fd),
      .o_sat_fe      (sat_car_fe)
  );

  // Decision feedback, one section per output polarization
  hd_dfe u_dfe (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_test_en   (i_test_en),
      .i_en        (en_dfe),
      .i_cfg       (cfg.dfe),
      .i_order     (cfg.slicer.order),
      .i_leak_shift(cfg.adapt.leak_shift),
      .i_decim_m1  (cfg.adapt.decim_m1),
      .i_slot_start(slot_start),
      .i_slot_valid(slot_valid),
      .i_slot_phase(slot_phase),
      .i_slot_count(slot_count),
      .i_mode      (eq_mode),
      .i_track     (acq_track),
      .i_restart   (acq_restart),
      .i_snap_hold (snap_hold),
      .i_valid     (rot_valid),
      .i_r         (rot_z),
      .i_meta      (rot_meta),
      .o_valid     (dfe_valid),
      .o_z         (dfe_z),
      .o_meta      (dfe_meta),
      .o_on        (dfe_on),
      .i_tap_we    (dfe_tap_we),
      .i_tap_pol   (tap_path[0]),
      .i_tap_idx   (tap_idx[DFE_IDX_W-1:0]),
      .i_tap_wdata (tap_wdata),
      .o_tap_rdata (dfe_tap_rdata),
      .o_taps      (dfe_taps),
      .o_mode      (dfe_mode),
      .o_fallback  (dfe_fallback),
      .o_trips     (dfe_trips),
      .o_guard_trip(dfe_guard_trip),
      .o_guard_loss(dfe_guard_loss),
      .o_sat       (sat_dfe),
      .o_sat_tap   (sat_dfe_tap)
  );

  // Slicer and soft demapper
  hd_slicer u_slicer (
      .i_clk      (i_clk),
      .i_rst_n    (dp_rst_n),
      .i_test_en  (i_test_en),
      .i_en       (en_slicer),
      .i_cfg      (cfg.slicer),
      .i_valid    (dfe_valid),
      .i_z        (dfe_z),
      .i_meta     (dfe_meta),
      .o_dec_valid(dec_valid),
      .o_dec      (dec),
      .o_dec_err  (dec_err),
      .o_dec_meta (dec_meta),
      .o_valid    (llr_valid),
      .o_llr      (llr),
      .o_order    (llr_order),
      .o_meta     (llr_meta),
      .o_sat      (sat_llr),
      .o_sat_err  (sat_dec_err)
  );

  // Acquisition sequencer
  hd_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_test_en       (i_test_en),
      .i_en            (en_acq),
      .i_cfg           (cfg),
      .i_run           (run),
      .i_idle          (idle),
      .i_host_restart  (restart),
      .i_slot_start    (slot_start),
      .i_slot_valid    (slot_valid),
      .i_slot_phase    (slot_phase),
      .i_slot_count    (slot_count),
      .i_taps          (taps),
      .i_eq_valid      (cma_src_valid),
      .i_eq_y          (cma_src),
      .i_eq_meta       (cma_src_meta),
      .i_dec_valid     (dec_valid),
      .i_dec_err       (dec_err),
      .i_dec_meta      (dec_meta),
      .i_llr_valid     (llr_valid),
      .i_llr_meta      (llr_meta),
      .i_dfe_valid     (dfe_valid),
      .i_dfe_count     (dfe_meta.count),
      .i_guard_loss    (dfe_guard_loss),
      .o_eq_mode       (eq_mode),
      .o_track         (acq_track),
      .o_fd_mode       (car_fd_mode),
      .o_step_cma      (acq_step_cma),
      .o_car_set       (car_set),
      .o_fe_ctl        (car_fe_ctl),
      .o_restart       (acq_restart),
      .o_restart_keep  (acq_restart_keep),
      .o_restart_center(acq_restart_center),
      .o_restart_init  (acq_restart_init),
      .o_restart_gain  (acq_restart_gain),
      .o_lock          (acq_lock_slot),
      .o_lock_stream   (acq_lock),
      .o_mse           (acq_mse),
      .o_mse_valid     (acq_mse_valid),
      .o_disp          (acq_disp),
      .o_state         (acq_state),
      .o_restarts      (acq_restarts),
      .o_fail          (acq_fail),
      .o_sat           (sat_acq)
  );

  // Monitor
  hd_mon u_mon (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_test_en      (i_test_en),
      .i_en           (en_mon),
      .i_cfg          (cfg.mon),
      .i_slot_valid   (slot_valid),
      .i_slot_phase   (slot_phase),
      .i_slot_count   (slot_count),
      .i_taps         (taps),
      .i_dfe_taps     (dfe_taps),
      .i_eq_valid     (eq_valid),
      .i_eq_y         (eq_y),
      .i_eq_count     (eq_meta.count),
      .i_rot_valid    (rot_valid),
      .i_rot_z        (rot_z),
      .i_rot_count    (rot_meta.count),
      .i_dec_valid    (dec_valid),
      .i_dec          (dec),
      .i_dec_err      (dec_err),
      .i_dec_meta     (dec_meta),
      .i_capture      (capture),
      .i_snapshot     (snapshot),
      .i_cap_rd       (cap_rd),
      .i_cap_addr     (cap_addr),
      .o_cap_rdata    (cap_rdata),
      .o_cap_rvalid   (cap_rvalid),
      .o_cap_busy     (cap_busy),
      .o_snap_hold    (snap_hold),
      .o_mer          (mer),
      .o_mer_err      (mer_err),
      .o_mer_sig      (mer_sig),
      .o_capture_done (hw_event.capture_done),
      .o_snapshot_done(hw_event.snapshot_done),
      .o_sat          (sat_mer)
  );

  assign hw_event.acq_fail = acq_fail;

  // Output buffers, one per polarization
  for (genvar p = 0; p < NPOL; p++) begin : g_out
    hd_out u_out (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_srst    (srst),
        .i_test_en (i_test_en),
        .i_en      (en_out),
        .i_valid   (llr_valid),
        .i_llr     (llr[p]),
        .i_order   (llr_order),
        .i_lock    (acq_lock[p]),
        .i_meta    (llr_meta),
        .o_tvalid  (o_m_axis_tvalid[p]),
        .i_tready  (i_m_axis_tready[p]),
        .o_tdata   (o_m_axis_tdata[p]),
        .o_tuser   (o_m_axis_tuser[p]),
        .o_overflow(overflow[p]),
        .o_tag_done(out_tag_done[p]),
        .o_level   (out_level[p])
    );
  end

  // Tagged symbol leaves the pipeline
  assign tag_done = out_tag_done[0];

  // Status collection
  always_comb begin
    status = '0;
    for (int p = 0; p < NPOL; p++) begin
      status.agc_gain[p] = agc_gain[p];
      status.iq_gain[p] = iq_gain[p];
      status.iq_phase[p] = iq_phase[p];
      status.agc_power[p] = agc_power[p];
      status.out_level[p] = out_level[p];
      status.lock[p] = acq_lock_slot[p];
      status.acq_mse[p] = acq_mse[p];
      status.acq_disp[p] = acq_disp[p];
    end
    status.acq_state = acq_state;
    status.acq_restarts = acq_restarts;
    for (int p = 0; p < NPOL; p++) begin
      status.mer[p] = mer[p];
      status.mer_err[p] = mer_err[p];
      status.mer_sig[p] = mer_sig[p];
    end
    status.cap_busy = cap_busy;
    for (int path = 0; path < NPATH; path++) begin
      status.trim[path] = 16'(trim[path]);
      for (int bank = 0; bank < NBANK; bank++) begin
        status.bank_energy[path][bank] = bank_energy[path][bank];
      end
    end
    status.tim_integ = tim_integ;
    status.car_freq = car_freq;
    status.car_phase = car_phase;
    for (int p = 0; p < NPOL; p++) begin
      status.dfe_mode[p] = dfe_mode[p];
      status.dfe_fallback[p] = dfe_fallback[p];
      status.dfe_trips[p] = dfe_trips[p];
    end
  end

  // Saturation and overflow events
  always_comb begin
    sat = '0;
    for (int p = 0; p < NPOL; p++) begin
      sat[SAT_IN_GAP_H+p] = in_gap[p];
      sat[SAT_FRONT_DC_H+p] = sat_dc[p];
      sat[SAT_FRONT_IQ_H+p] = sat_iq[p];
      sat[SAT_FRONT_AGC_H+p] = sat_agc[p];
      sat[SAT_FARROW_H+p] = sat_farrow[p];
      sat[SAT_FEQ_H+p] = sat_feq[p];
      sat[SAT_CAR_ROT_H+p] = sat_rot[p];
      sat[SAT_CAR_LOOP_H+p] = sat_car_loop[p];
      sat[SAT_LLR_H+p] = sat_llr[p];
      sat[SAT_ERR_H+p] = sat_car_err[p];
      sat[SAT_DEC_ERR_H+p] = sat_dec_err[p];
      sat[OVF_OUT_H+p] = overflow[p];
      sat[SAT_ACQ_METRIC_H+p] = sat_acq[p];
      sat[SAT_MER_H+p] = sat_mer[p];
      sat[SAT_UPD_ERR_H+p] = sat_upd_err[p];
      sat[SAT_CAR_FD_H+p] = sat_car_fd[p];
      sat[SAT_DFE_H+p] = sat_dfe[p];
      sat[SAT_DFE_TAP_H+p] = sat_dfe_tap[p];
      sat[DFE_GUARD_H+p] = dfe_guard_trip[p];
      sat[SAT_CAR_FE_H+p] = sat_car_fe[p];
    end
    for (int path = 0; path < NPATH; path++) begin
      sat[SAT_TAP_HH+path] = sat_tap[path];
    end
    sat[SAT_TIM_NCO] = sat_nco;
    sat[SAT_TIM_LOOP] = sat_tim_loop;
  end

endmodule
