// Carrier recovery

module hd_carrier
  import hd_pkg::*;
#(parameter int DEC_DELAY = 0) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_test_en,
    input  logic                          i_en,
    input  cfg_carrier_t                  i_cfg,
    input  order_t                        i_order,
    input  logic                          i_slot_start,
    input  symcnt_t                       i_slot_count,
    input  logic                          i_fd_mode,
    input  car_set_e                      i_car_set,
    input  logic                          i_restart,
    input  logic                          i_valid,
    input  cplx_t        [NPOL-1:0]       i_y,
    input  meta_t                         i_meta,
    output logic                          o_valid,
    output cplx_t        [NPOL-1:0]       o_z,
    output meta_t                         o_meta,
    input  logic                          i_dec_valid,
    input  cplx_t        [NPOL-1:0]       i_dec,
    input  cplx_t        [NPOL-1:0]       i_dec_err,
    input  meta_t                         i_dec_meta,
    output logic                          o_err_valid,
    output cplx_t        [NPOL-1:0]       o_err,
    output meta_t                         o_err_meta,
    output logic         [     1:0][23:0] o_freq,
    output logic         [     1:0][15:0] o_phase,
    output logic         [NPOL-1:0]       o_sat_rot,
    output logic         [NPOL-1:0]       o_sat_loop,
    output logic         [NPOL-1:0]       o_sat_err,
    output logic         [NPOL-1:0]       o_sat_fd
);

  localparam int ROT_STAGES = 10;
  localparam int DEC_STAGES = 7;
  localparam int HOLD_STAGE = 5;
  localparam int ERR_STAGE = 4;
  localparam int LOOP_STAGE = 3;
  localparam int STORE_STAGE = 7;
  localparam int SLOT_CYCLES = 4;
  localparam int PIPE_STAGES = CAR_FD_PUSH + DEC_DELAY;
  localparam int WIDTH_STAGE = 6;
  localparam int AGE_STAGE = 14;
  localparam int SLOT_DEPTH = 8;
  localparam int SLOT_PTR_W = $clog2(SLOT_DEPTH);
  localparam int SPAN_W = 5;
  localparam int VOID_W = $clog2(D_CAR);

  // Active configuration
  logic load_cfg;
  logic reload;
  logic loop_en_r;
  logic freeze_r;
  step_t kp_r;
  step_t ki_r;
  step_t kf_r;
  logic [7:0] fd_span_r;
  logic [7:0] fd_ring_tol_r;
  logic dd_weight_r;
  step_t kp_track_r;
  step_t ki_track_r;
  step_t kf_low_r;
  order_t order_r;
  logic signed [23:0] freq_init_r;
  logic loop_on_sel;
  step_t kp_sel;
  step_t ki_sel;
  step_t kf_sel;
  logic [7:0] fd_span_sel;
  logic [7:0] fd_ring_tol_sel;
  logic dd_weight_sel;
  step_t kp_track_sel;
  step_t ki_track_sel;
  step_t kf_low_sel;
  order_t order_sel;
  logic clk_cfg;
  logic unused_inputs;

  // The detector choice comes from i_fd_mode, which carries fd_en when the sequencer is off
  assign unused_inputs = ^{i_cfg.fd_en, i_slot_count[CNT_W-1:8]};

  assign load_cfg = i_valid & i_meta.tag;

  // Reload the integrator only for a new start frequency, so other commits keep the tracked value
  assign reload = load_cfg & (i_cfg.freq_init != freq_init_r);
  assign loop_on_sel = load_cfg ? (i_cfg.loop_en & ~i_cfg.freeze) : (loop_en_r & ~freeze_r);
  assign kp_sel = load_cfg ? i_cfg.kp : kp_r;
  assign ki_sel = load_cfg ? i_cfg.ki : ki_r;
  assign kf_sel = load_cfg ? i_cfg.kf : kf_r;
  assign fd_span_sel = load_cfg ? i_cfg.fd_span : fd_span_r;
  assign fd_ring_tol_sel = load_cfg ? i_cfg.fd_ring_tol : fd_ring_tol_r;
  assign dd_weight_sel = load_cfg ? i_cfg.dd_weight : dd_weight_r;
  assign kp_track_sel = load_cfg ? i_cfg.kp_track : kp_track_r;
  assign ki_track_sel = load_cfg ? i_cfg.ki_track : ki_track_r;
  assign kf_low_sel = load_cfg ? i_cfg.kf_low : kf_low_r;
  assign order_sel = load_cfg ? i_order : order_r;

  hd_clock_gate u_gate_cfg (
      .i_clk    (i_clk),
      .i_en     ((i_en & load_cfg) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cfg)
  );

  always_ff @(posedge clk_cfg) begin
    if (!i_rst_n || load_cfg) begin
      loop_en_r <= i_cfg.loop_en;
      freeze_r <= i_cfg.freeze;
      kp_r <= i_cfg.kp;
      ki_r <= i_cfg.ki;
      kf_r <= i_cfg.kf;
      fd_span_r <= i_cfg.fd_span;
      fd_ring_tol_r <= i_cfg.fd_ring_tol;
      dd_weight_r <= i_cfg.dd_weight;
      kp_track_r <= i_cfg.kp_track;
      ki_track_r <= i_cfg.ki_track;
      kf_low_r <= i_cfg.kf_low;
      order_r <= i_order;
      freq_init_r <= i_cfg.freq_init;
    end
  end

  // Mode and restart of each slot, held by count until the symbol arrives
  logic clk_slot;
  logic mode_due_r;
  logic [SLOT_PTR_W-1:0] mode_ptr_r;
  logic [SLOT_DEPTH-1:0] mode_slot_r;
  logic [SLOT_DEPTH-1:0] restart_slot_r;
  car_set_e set_slot_r[SLOT_DEPTH];
  logic [SLOT_PTR_W-1:0] slot_ptr;
  logic [SLOT_PTR_W-1:0] symbol_ptr;
  logic mode_0;
  logic restart_0;
  car_set_e set_0;

  assign slot_ptr   = i_slot_count[SLOT_PTR_W-1:0];
  assign symbol_ptr = i_meta.count[SLOT_PTR_W-1:0];
  assign mode_0     = mode_slot_r[symbol_ptr];
  assign restart_0  = restart_slot_r[symbol_ptr];
  assign set_0      = set_slot_r[symbol_ptr];

  hd_clock_gate u_gate_slot (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_slot_start | mode_due_r)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_slot)
  );

  // Sample the mode one cycle after the slot start, when a commit of that slot is visible
  always_ff @(posedge clk_slot) begin
    if (!i_rst_n) begin
      mode_due_r <= 1'b0;
      mode_ptr_r <= '0;
      mode_slot_r <= '0;
      restart_slot_r <= '0;
    end else begin
      mode_due_r <= i_slot_start;
      if (i_slot_start) begin
        mode_ptr_r <= slot_ptr;
        restart_slot_r[slot_ptr+1'b1] <= i_restart;
      end
      if (mode_due_r) begin
        mode_slot_r[mode_ptr_r] <= i_fd_mode;
      end
    end
  end

  // Sample the gain set of the slot with its mode
  always_ff @(posedge clk_slot) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOT_DEPTH; s++) begin
        set_slot_r[s] <= CAR_SET_HOST;
      end
    end else if (mode_due_r) begin
      set_slot_r[mode_ptr_r] <= i_car_set;
    end
  end

  // Take the gains of the symbol's set
  step_t kp_eff;
  step_t ki_eff;
  step_t kf_eff;
  logic dd_weight_eff;

  always_comb begin
    kp_eff = kp_sel;
    ki_eff = ki_sel;
    kf_eff = kf_sel;
    dd_weight_eff = dd_weight_sel;
    if (set_0 != CAR_SET_HOST) begin
      dd_weight_eff = set_0 != CAR_SET_TRACK;
    end
    if (set_0 == CAR_SET_LOW || set_0 == CAR_SET_TRACK) begin
      kf_eff = kf_low_sel;
    end
    if (set_0 == CAR_SET_TRACK) begin
      kp_eff = kp_track_sel;
      ki_eff = ki_track_sel;
    end
  end

  // Order and weight choice of each symbol, held by count until its decision returns
  logic clk_order;
  order_t dd_order_r[SLOT_DEPTH];
  logic [SLOT_DEPTH-1:0] dd_weight_slot_r;
  order_t dd_order;
  logic dd_weight;
  order_t order_eff;

  assign order_eff = (order_sel > order_t'(MAX_ORDER_CODE)) ? order_t'(MAX_ORDER_CODE) : order_sel;
  assign dd_order  = dd_order_r[i_dec_meta.count[SLOT_PTR_W-1:0]];
  assign dd_weight = dd_weight_slot_r[i_dec_meta.count[SLOT_PTR_W-1:0]];

  hd_clock_gate u_gate_order (
      .i_clk    (i_clk),
      .i_en     (i_en & i_valid),
      .i_test_en(i_test_en),
      .o_clk    (clk_order)
  );

  always_ff @(posedge clk_order) begin
    dd_order_r[symbol_ptr] <= order_eff;
    dd_weight_slot_r[symbol_ptr] <= dd_weight_eff;
  end

  // Drop the entries of symbols before a restart
  logic [VOID_W-1:0] void_r;
  logic drop_0;

  assign drop_0 = restart_0 | (void_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      void_r <= '0;
    end else if (i_en && i_valid) begin
      if (restart_0) begin
        void_r <= VOID_W'(D_CAR - 1);
      end else if (void_r != '0) begin
        void_r <= void_r - 1'b1;
      end
    end
  end

  // Stage valids with the mode and restart of each symbol
  logic [PIPE_STAGES:1] pipe_valid_r;
  logic [PIPE_STAGES-1:0] pipe_valid;
  logic [PIPE_STAGES:1] mode_r;
  logic [PIPE_STAGES-1:0] mode;
  logic [AGE_STAGE:1] restart_r;
  logic [DEC_STAGES-1:1] dec_valid_r;
  logic [DEC_STAGES-1:0] dec_valid;

  assign pipe_valid = {pipe_valid_r[PIPE_STAGES-1:1], i_valid};
  assign mode = {mode_r[PIPE_STAGES-1:1], mode_0};
  assign dec_valid = {dec_valid_r, i_dec_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
      mode_r <= '0;
      restart_r <= '0;
      dec_valid_r <= '0;
    end else begin
      pipe_valid_r <= pipe_valid;
      mode_r <= mode & pipe_valid;
      restart_r <= {restart_r[AGE_STAGE-1:1], restart_0} & pipe_valid[AGE_STAGE-1:0];
      dec_valid_r <= dec_valid[DEC_STAGES-2:0];
    end
  end

  // Clock gates and stage selects of the shared multipliers
  logic [ROT_STAGES:1] clk_rot;
  logic [DEC_STAGES:1] clk_dec;
  logic [PIPE_STAGES:CAR_FD_EN] clk_fd;
  logic [PIPE_STAGES:0] fd_valid;
  logic clk_age;
  logic clk_queue;
  logic clk_store;
  logic clk_rot_first;
  logic clk_rot_second;
  logic clk_err_first;
  logic clk_err_second;
  logic clk_index_first;
  logic clk_index_second;
  logic clk_weight_first;
  logic clk_weight_second;
  logic clk_scale_first;
  logic clk_scale_second;
  logic clk_ref_first;
  logic clk_ref_second;
  logic clk_cross_first;
  logic clk_cross_second;
  logic queue_pop;
  logic queue_push;
  logic store_push;
  logic store_pop;

  assign queue_pop  = i_valid;
  assign queue_push = pipe_valid_r[PIPE_STAGES];
  assign store_push = pipe_valid_r[STORE_STAGE];
  assign store_pop  = i_dec_valid;
  assign fd_valid   = {pipe_valid_r & mode_r, i_valid & mode_0};

  // Frequency detector stages run only for symbols in FD mode
  for (genvar s = CAR_FD_EN; s <= PIPE_STAGES; s++) begin : g_gate_fd
    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & fd_valid[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_fd[s])
    );
  end

  hd_clock_gate u_gate_age (
      .i_clk    (i_clk),
      .i_en     ((i_en & pipe_valid[AGE_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_age)
  );

  // Rotator products: squares in cycle 4 for FD symbols, rotation in cycles 6 and 7
  hd_clock_gate u_gate_rot_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[4] | pipe_valid[6] | pipe_valid[7])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_rot_first)
  );

  hd_clock_gate u_gate_rot_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[5] | pipe_valid[7] | pipe_valid[8])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_rot_second)
  );

  // Error products: derotation in cycles 0 and 1, DD detector in cycle 2
  hd_clock_gate u_gate_err_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (dec_valid[0] | dec_valid[1] | dec_valid[2])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_err_first)
  );

  hd_clock_gate u_gate_err_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (dec_valid[1] | dec_valid[2] | dec_valid[3])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_err_second)
  );

  // Weight index in error cycles 1 and 2, weighting in cycles 5 and 6
  hd_clock_gate u_gate_index_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & dec_valid[1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_index_first)
  );

  hd_clock_gate u_gate_index_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & dec_valid[2]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_index_second)
  );

  hd_clock_gate u_gate_weight_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & dec_valid[HOLD_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_weight_first)
  );

  hd_clock_gate u_gate_weight_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & dec_valid[HOLD_STAGE+1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_weight_second)
  );

  // Ring scaling in cycles 10 and 11, reference scaling in 14 and 15, cross product in 17 and 18
  hd_clock_gate u_gate_scale_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[10] | fd_valid[11])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_scale_first)
  );

  hd_clock_gate u_gate_scale_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[11] | fd_valid[12])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_scale_second)
  );

  hd_clock_gate u_gate_ref_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[14] | fd_valid[15])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_ref_first)
  );

  hd_clock_gate u_gate_ref_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[15] | fd_valid[16])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_ref_second)
  );

  hd_clock_gate u_gate_cross_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[17] | fd_valid[18])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cross_first)
  );

  hd_clock_gate u_gate_cross_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (fd_valid[18] | fd_valid[19])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cross_second)
  );

  hd_clock_gate u_gate_queue (
      .i_clk    (i_clk),
      .i_en     ((i_en & (queue_pop | queue_push)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_queue)
  );

  hd_clock_gate u_gate_store (
      .i_clk    (i_clk),
      .i_en     ((i_en & (store_push | store_pop)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_store)
  );

  // Meta travels with the symbol, and its chains gate the rotator and error stages
  logic [ROT_STAGES:1] rot_valid_r;
  logic [ERR_STAGE:1] err_valid_r;
  logic [ROT_STAGES:1][$bits(meta_t)-1:0] rot_meta_all;
  logic [ERR_STAGE:1][$bits(meta_t)-1:0] err_meta_all;
  logic [ERR_STAGE:1] clk_err;
  logic clk_hold;

  hd_pipe #(
      .WIDTH ($bits(meta_t)),
      .STAGES(ROT_STAGES)
  ) u_rot_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_valid),
      .i_data   (i_meta),
      .o_valid  (rot_valid_r),
      .o_data   (rot_meta_all),
      .o_clk    (clk_rot)
  );

  hd_pipe #(
      .WIDTH ($bits(meta_t)),
      .STAGES(ERR_STAGE)
  ) u_err_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_dec_valid),
      .i_data   (i_dec_meta),
      .o_valid  (err_valid_r),
      .o_data   (err_meta_all),
      .o_clk    (clk_err)
  );

  hd_clock_gate u_gate_hold (
      .i_clk    (i_clk),
      .i_en     ((i_en & dec_valid[HOLD_STAGE-1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_hold)
  );

  assign clk_dec = {clk_weight_second, clk_weight_first, clk_hold, clk_err};

  // Detector settings travel with FD symbols to the ring selection and the pair decision
  typedef struct packed {
    order_t order;
    logic [7:0] tol;
    logic [SPAN_W-1:0] span;
  } fd_cfg_t;

  fd_cfg_t fd_cfg_in;
  logic [AGE_STAGE:1] fd_cfg_valid_r;
  logic [AGE_STAGE:1][$bits(fd_cfg_t)-1:0] fd_cfg_all;
  logic [AGE_STAGE:1] clk_fd_cfg;
  fd_cfg_t fd_cfg_width;
  fd_cfg_t fd_cfg_ring;
  fd_cfg_t fd_cfg_age;

  assign fd_cfg_in.order = (order_sel > order_t'(MAX_ORDER_CODE)) ? order_t'(MAX_ORDER_CODE)
      : order_sel;
  assign fd_cfg_in.tol = fd_ring_tol_sel;
  assign fd_cfg_in.span = (fd_span_sel > 8'(CAR_FD_SPAN_MAX)) ? SPAN_W'(CAR_FD_SPAN_MAX)
      : SPAN_W'(fd_span_sel);

  hd_pipe #(
      .WIDTH ($bits(fd_cfg_t)),
      .STAGES(AGE_STAGE)
  ) u_fd_cfg_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (fd_valid[0]),
      .i_data   (fd_cfg_in),
      .o_valid  (fd_cfg_valid_r),
      .o_data   (fd_cfg_all),
      .o_clk    (clk_fd_cfg)
  );

  assign fd_cfg_width = fd_cfg_t'(fd_cfg_all[WIDTH_STAGE]);
  assign fd_cfg_ring  = fd_cfg_t'(fd_cfg_all[WIDTH_STAGE+1]);
  assign fd_cfg_age   = fd_cfg_t'(fd_cfg_all[AGE_STAGE]);

  // Each stage reads only the settings it needs, and the detector stages have their own gates
  logic unused_fd;

  assign unused_fd = ^{fd_cfg_valid_r, clk_fd_cfg, fd_cfg_width.span, fd_cfg_ring.tol, fd_cfg_ring.span,
                       fd_cfg_age.order, fd_cfg_age.tol, fd_valid[PIPE_STAGES], fd_valid[3:1]};

  // Ring tolerance in energy units of the order
  logic [CAR_RING_W_W-1:0] ring_width_r;
  logic [CAR_RING_W_W+5:0] ring_width_full;

  assign ring_width_full = (CAR_RING_W_W + 6)'(fd_cfg_width.tol)
      * (CAR_RING_W_W + 6)'(LEVEL_A[fd_cfg_width.order] * LEVEL_A[fd_cfg_width.order]);

  always_ff @(posedge clk_fd[WIDTH_STAGE+1]) begin
    ring_width_r <= CAR_RING_W_W'(ring_width_full >> 6);
  end

  // One loop per polarization
  logic [NPOL-1:0] sat_rot;
  logic [NPOL-1:0] sat_loop;
  logic [NPOL-1:0] sat_err;
  logic [NPOL-1:0] sat_fd;
  logic [NPOL-1:0][23:0] freq;
  logic [NPOL-1:0][15:0] phase;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    hd_carrier_loop #(
        .ROT_STAGES(ROT_STAGES),
        .DEC_STAGES(DEC_STAGES), .PUSH_STAGE(PIPE_STAGES)
    ) u_loop (
        .i_rst_n           (i_rst_n),
        .i_clk_rot         (clk_rot),
        .i_clk_dec         (clk_dec),
        .i_clk_fd          (clk_fd),
        .i_clk_scale_first (clk_scale_first),
        .i_clk_scale_second(clk_scale_second),
        .i_clk_ref_first   (clk_ref_first),
        .i_clk_ref_second  (clk_ref_second),
        .i_clk_cross_first (clk_cross_first),
        .i_clk_cross_second(clk_cross_second),
        .i_clk_age         (clk_age),
        .i_clk_rot_first   (clk_rot_first),
        .i_clk_rot_second  (clk_rot_second),
        .i_clk_err_first   (clk_err_first),
        .i_clk_err_second  (clk_err_second),
        .i_clk_index_first (clk_index_first),
        .i_clk_index_second(clk_index_second),
        .i_clk_queue       (clk_queue),
        .i_clk_store       (clk_store),
        .i_rot_direct      (pipe_valid[6]),
        .i_rot_mirror      (pipe_valid[7]),
        .i_err_mirror      (dec_valid[1]),
        .i_err_detect      (dec_valid[2]),
        .i_scale_second    (pipe_valid[11]),
        .i_ref_second      (pipe_valid[15]),
        .i_cross_second    (pipe_valid[18]),
        .i_pop             (queue_pop),
        .i_push            (queue_push),
        .i_store_push      (store_push),
        .i_store_pop       (store_pop),
        .i_reload          (reload),
        .i_drop            (drop_0),
        .i_restart_base    (restart_r[2]),
        .i_restart_phase   (restart_r[4]),
        .i_loop_on         (loop_on_sel),
        .i_kp              (kp_eff),
        .i_ki              (ki_eff),
        .i_kf              (kf_eff),
        .i_freq_init       (freq_init_r),
        .i_freq_reset      (i_cfg.freq_init),
        .i_fd_order        (fd_cfg_ring.order),
        .i_fd_ring_width   (ring_width_r),
        .i_fd_span         (fd_cfg_age.span),
        .i_fd_mode_age     (mode_r[AGE_STAGE]),
        .i_fd_restart_age  (restart_r[AGE_STAGE]),
        .i_push_mode       (mode_r[PIPE_STAGES]),
        .i_dd_order        (dd_order),
        .i_dd_weight       (dd_weight),
        .i_y               (i_y[p]),
        .i_dec             (i_dec[p]),
        .i_dec_err         (i_dec_err[p]),
        .o_z               (o_z[p]),
        .o_sat_rot         (sat_rot[p]),
        .o_sat_loop        (sat_loop[p]),
        .o_err             (o_err[p]),
        .o_sat_err         (sat_err[p]),
        .o_sat_fd          (sat_fd[p]),
        .o_freq            (freq[p]),
        .o_phase           (phase[p])
    );
  end

  always_comb begin
    o_freq  = '0;
    o_phase = '0;
    for (int p = 0; p < NPOL; p++) begin
      o_freq[p]  = freq[p];
      o_phase[p] = phase[p];
    end
  end

  assign o_valid = rot_valid_r[ROT_STAGES];
  assign o_meta = meta_t'(rot_meta_all[ROT_STAGES]);
  assign o_err_valid = err_valid_r[ERR_STAGE];
  assign o_err_meta = meta_t'(err_meta_all[ERR_STAGE]);
  assign o_sat_rot = sat_rot & {NPOL{pipe_valid_r[ROT_STAGES]}};
  assign o_sat_loop = sat_loop & {NPOL{pipe_valid_r[LOOP_STAGE]}};
  assign o_sat_err = sat_err & {NPOL{err_valid_r[ERR_STAGE]}};
  assign o_sat_fd = sat_fd & {NPOL{pipe_valid_r[PIPE_STAGES] & mode_r[PIPE_STAGES]}};

`ifndef SYNTHESIS
  // Symbol spacing
  logic [1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= 2'd3;
    end else if (i_valid) begin
      gap_r <= '0;
    end else if (gap_r != 2'd3) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // Count of the symbol each slot entry was written for
  logic [7:0] mode_count_r[SLOT_DEPTH];
  logic [7:0] restart_count_r[SLOT_DEPTH];
  logic [SLOT_DEPTH-1:0] restart_written_r;
  logic [7:0] mode_slot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_written_r <= '0;
    end else begin
      if (i_slot_start) begin
        mode_slot_count_r <= i_slot_count[7:0];
        restart_count_r[slot_ptr+1'b1] <= i_slot_count[7:0] + 8'd1;
        restart_written_r[slot_ptr+1'b1] <= 1'b1;
      end
      if (mode_due_r) begin
        mode_count_r[mode_ptr_r] <= mode_slot_count_r;
      end
    end
  end

  // Symbols arrive at least one slot apart, which the loop filter relies on
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> gap_r == 2'(SLOT_CYCLES - 1))
  else $error("hd_carrier: symbols closer than %0d cycles", SLOT_CYCLES);

  // A symbol takes the mode and restart of its own slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> mode_count_r[symbol_ptr] == i_meta.count[7:0])
  else $error("hd_carrier: detector mode not from the slot of symbol %0d", i_meta.count);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && restart_written_r[symbol_ptr]) |-> restart_count_r[symbol_ptr] == i_meta.count[7:0])
  else $error("hd_carrier: restart not from the slot before symbol %0d", i_meta.count);

  // A decision is weighted with the order of its own symbol
  logic [7:0] order_count_r[SLOT_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      order_count_r[symbol_ptr] <= i_meta.count[7:0];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid |-> order_count_r[i_dec_meta.count[SLOT_PTR_W-1:0]] == i_dec_meta.count[7:0])
  else $error("hd_carrier: order of symbol %0d not held for its decision", i_dec_meta.count);

  // The loop delay stays within eight symbols, and a push precedes the pop of its entry
  assert property (@(posedge i_clk) D_CAR <= 8 && PIPE_STAGES < D_CAR * SLOT_CYCLES)
  else $error("hd_carrier: loop delay of %0d symbols does not hold", D_CAR);
`endif

endmodule
