// Carrier recovery

module hd_carrier
  import hd_pkg::*;
#(
    parameter int DEC_DELAY = 0
) (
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
    input  car_fe_ctl_t                   i_fe_ctl,
    input  logic                          i_restart,
    input  logic         [NPOL-1:0]       i_restart_keep,
    input  logic                          i_cma_y,
    input  logic                          i_valid,
    input  cplx_t        [NPOL-1:0]       i_y,
    input  meta_t                         i_meta,
    output logic                          o_valid,
    output cplx_t        [NPOL-1:0]       o_z,
    output meta_t                         o_meta,
    input  logic                          i_dfe_valid,
    input  cplx_t        [NPOL-1:0]       i_dfe_z,
    input  logic         [NPOL-1:0]       i_dfe_on,
    input  meta_t                         i_dfe_meta,
    input  logic                          i_dec_valid,
    input  cplx_t        [NPOL-1:0]       i_dec,
    input  cplx_t        [NPOL-1:0]       i_dec_err,
    input  meta_t                         i_dec_meta,
    output logic                          o_err_valid,
    output cplx_t        [NPOL-1:0]       o_err,
    output meta_t                         o_err_meta,
    output logic                          o_src_valid,
    output cplx_t        [NPOL-1:0]       o_src,
    output meta_t                         o_src_meta,
    output logic         [     1:0][23:0] o_freq,
    output logic         [     1:0][15:0] o_phase,
    output logic         [NPOL-1:0]       o_sat_rot,
    output logic         [NPOL-1:0]       o_sat_loop,
    output logic         [NPOL-1:0]       o_sat_err,
    output logic         [NPOL-1:0]       o_sat_fd,
    output logic         [NPOL-1:0]       o_sat_fe
);

  localparam int ROT_STAGES = 10;
  localparam int DEC_STAGES = 7;
  localparam int HOLD_STAGE = 5;
  localparam int ERR_STAGE = 4;
  localparam int LOOP_STAGE = 3;
  localparam int INTEG_STAGE = 2;
  localparam int FE_OPEN_STAGE = ROT_STAGES + 7;
  localparam int STORE_STAGE = 7;
  localparam int SLOT_CYCLES = 4;
  localparam int PIPE_STAGES = CAR_FD_PUSH + DEC_DELAY;
  localparam int WIDTH_STAGE = 6;
  localparam int AGE_STAGE = 14;
  localparam int SLOT_DEPTH = 8;
  localparam int SLOT_PTR_W = $clog2(SLOT_DEPTH);
  localparam int SPAN_W = 5;
  localparam int VOID_W = $clog2(D_CAR);

  // Active configuration and the gains of the symbol's set
  logic reload;
  logic loop_on_sel;
  step_t kp_r1;
  step_t ki_r1;
  step_t kf_r1;
  logic dd_weight_eff;
  order_t order_sel;
  logic [7:0] fd_span_sel;
  logic [7:0] fd_ring_tol_sel;
  logic cma_y_sel;
  logic signed [23:0] freq_init_r;
  logic unused_count;

  assign unused_count = ^i_meta.count[CNT_W-1:8];

  // Mode, gain set, estimator control and restart of each slot, held by count until the symbol
  // arrives
  logic [SLOT_PTR_W-1:0] symbol_ptr;
  logic mode_0;
  logic restart_0;
  logic [NPOL-1:0] keep_0;
  car_set_e set_0;
  car_fe_ctl_t fe_ctl_0;

  assign symbol_ptr = i_meta.count[SLOT_PTR_W-1:0];

  hd_carrier_slot #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_slot (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_en          (i_en),
      .i_slot_start  (i_slot_start),
      .i_slot_count  (i_slot_count),
      .i_fd_mode     (i_fd_mode),
      .i_car_set     (i_car_set),
      .i_fe_ctl      (i_fe_ctl),
      .i_restart     (i_restart),
      .i_restart_keep(i_restart_keep),
      .i_valid       (i_valid),
      .i_count       (i_meta.count),
      .o_mode        (mode_0),
      .o_restart     (restart_0),
      .o_keep        (keep_0),
      .o_set         (set_0),
      .o_fe_ctl      (fe_ctl_0)
  );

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

  // Equalizer output and source choice of each symbol, held by count until its section output is
  // turned back
  localparam int SRC_STAGES = 4;

  typedef struct packed {
    meta_t meta;
    logic [NPOL-1:0] on;
  } src_side_t;

  cplx_t [NPOL-1:0] src_y_r[SLOT_DEPTH];
  logic [SLOT_DEPTH-1:0] src_keep_r;
  logic [SRC_STAGES:1] src_valid_r;
  logic [SRC_STAGES:1][$bits(src_side_t)-1:0] src_side_all;
  logic [SRC_STAGES:1] clk_src;
  src_side_t src_side;
  logic [SLOT_PTR_W-1:0] src_ptr;
  cplx_t [NPOL-1:0] z_back;

  always_ff @(posedge clk_order) begin
    src_y_r[symbol_ptr] <= i_y;
    src_keep_r[symbol_ptr] <= cma_y_sel;
  end

  // The section's activity travels with its output through the four turn-back cycles
  hd_pipe #(
      .WIDTH ($bits(src_side_t)),
      .STAGES(SRC_STAGES)
  ) u_src_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_dfe_valid),
      .i_data   ({i_dfe_meta, i_dfe_on}),
      .o_valid  (src_valid_r),
      .o_data   (src_side_all),
      .o_clk    (clk_src)
  );

  assign src_side = src_side_t'(src_side_all[SRC_STAGES]);
  assign src_ptr  = src_side.meta.count[SLOT_PTR_W-1:0];

  // Take z turned back where the section ran, unless the host keeps y
  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      if (!src_keep_r[src_ptr] && src_side.on[p]) begin
        o_src[p] = z_back[p];
      end else begin
        o_src[p] = src_y_r[src_ptr][p];
      end
    end
  end

  assign o_src_valid = src_valid_r[SRC_STAGES];
  assign o_src_meta  = src_side.meta;

  logic unused_src;

  assign unused_src = ^{src_valid_r[SRC_STAGES-1:1], src_side_all[SRC_STAGES-1:1]};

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

  // Stage valids with the mode, quiet flag and restart of each symbol
  logic [PIPE_STAGES:1] pipe_valid_r;
  logic [PIPE_STAGES-1:0] pipe_valid;
  logic [PIPE_STAGES:1] mode_r;
  logic [PIPE_STAGES-1:0] mode;
  logic [PIPE_STAGES:1] quiet_r;
  logic [PIPE_STAGES-1:0] quiet;
  logic [AGE_STAGE:1] restart_r;
  logic [DEC_STAGES-1:1] dec_valid_r;
  logic [DEC_STAGES-1:0] dec_valid;

  assign pipe_valid = {pipe_valid_r[PIPE_STAGES-1:1], i_valid};
  assign mode = {mode_r[PIPE_STAGES-1:1], mode_0};
  assign quiet = {quiet_r[PIPE_STAGES-1:1], fe_ctl_0.quiet};
  assign dec_valid = {dec_valid_r, i_dec_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
      mode_r <= '0;
      quiet_r <= '0;
      restart_r <= '0;
      dec_valid_r <= '0;
    end else begin
      pipe_valid_r <= pipe_valid;
      mode_r <= mode & pipe_valid;
      quiet_r <= quiet & pipe_valid;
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
  logic clk_hold;
  logic queue_pop;
  logic queue_push;
  logic store_push;
  logic store_pop;

  assign queue_pop  = i_valid;
  assign queue_push = pipe_valid_r[PIPE_STAGES];
  assign store_push = pipe_valid_r[STORE_STAGE];
  assign store_pop  = i_dec_valid;
  assign fd_valid   = {pipe_valid_r & mode_r, i_valid & mode_0};

  hd_carrier_gate #(
      .PIPE_STAGES(PIPE_STAGES),
      .DEC_STAGES (DEC_STAGES),
      .AGE_STAGE  (AGE_STAGE),
      .HOLD_STAGE (HOLD_STAGE)
  ) u_gate (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_test_en          (i_test_en),
      .i_en               (i_en),
      .i_pipe_valid       (pipe_valid),
      .i_fd_valid         (fd_valid),
      .i_dec_valid        (dec_valid),
      .i_queue            (queue_pop | queue_push),
      .i_store            (store_push | store_pop | i_dfe_valid),
      .o_clk_fd           (clk_fd),
      .o_clk_age          (clk_age),
      .o_clk_rot_first    (clk_rot_first),
      .o_clk_rot_second   (clk_rot_second),
      .o_clk_err_first    (clk_err_first),
      .o_clk_err_second   (clk_err_second),
      .o_clk_index_first  (clk_index_first),
      .o_clk_index_second (clk_index_second),
      .o_clk_weight_first (clk_weight_first),
      .o_clk_weight_second(clk_weight_second),
      .o_clk_scale_first  (clk_scale_first),
      .o_clk_scale_second (clk_scale_second),
      .o_clk_ref_first    (clk_ref_first),
      .o_clk_ref_second   (clk_ref_second),
      .o_clk_cross_first  (clk_cross_first),
      .o_clk_cross_second (clk_cross_second),
      .o_clk_queue        (clk_queue),
      .o_clk_store        (clk_store),
      .o_clk_hold         (clk_hold)
  );

  // Meta travels with the symbol, and its chains gate the rotator and error stages
  logic [ROT_STAGES:1] rot_valid_r;
  logic [ERR_STAGE:1] err_valid_r;
  logic [ROT_STAGES:1][$bits(meta_t)-1:0] rot_meta_all;
  logic [ERR_STAGE:1][$bits(meta_t)-1:0] err_meta_all;
  logic [ERR_STAGE:1] clk_err;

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
                       fd_cfg_age.order, fd_cfg_age.tol};

  // Ring tolerance in energy units of the order
  logic [CAR_RING_W_W-1:0] ring_width_r;
  logic [CAR_RING_W_W+5:0] ring_width_full;

  assign ring_width_full = (CAR_RING_W_W + 6)'(fd_cfg_width.tol)
      * (CAR_RING_W_W + 6)'(LEVEL_A[fd_cfg_width.order] * LEVEL_A[fd_cfg_width.order]);

  always_ff @(posedge clk_fd[WIDTH_STAGE+1]) begin
    ring_width_r <= CAR_RING_W_W'(ring_width_full >> 6);
  end

  hd_carrier_cfg u_cfg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_en         (i_en),
      .i_clk_take   (clk_rot[1]),
      .i_cfg        (i_cfg),
      .i_order      (i_order),
      .i_cma_y      (i_cma_y),
      .i_valid      (i_valid),
      .i_tag        (i_meta.tag),
      .i_set        (set_0),
      .o_reload     (reload),
      .o_loop_on    (loop_on_sel),
      .o_kp         (kp_r1),
      .o_ki         (ki_r1),
      .o_kf         (kf_r1),
      .o_dd_weight  (dd_weight_eff),
      .o_order      (order_sel),
      .o_fd_span    (fd_span_sel),
      .o_fd_ring_tol(fd_ring_tol_sel),
      .o_cma_y      (cma_y_sel),
      .o_freq_init  (freq_init_r)
  );

  // Loop controls of the symbol, registered in stage 0 to keep the slot lookup off the input path
  logic reload_r1;
  logic open_r1;
  logic load_r1;
  logic [NPOL-1:0] keep_r1;
  logic [NPOL-1:0] keep_r2;

  always_ff @(posedge clk_rot[1]) begin
    reload_r1 <= reload;
    open_r1   <= ~loop_on_sel | drop_0;
    load_r1   <= fe_ctl_0.load & loop_on_sel;
    keep_r1   <= keep_0;
  end

  always_ff @(posedge clk_rot[2]) keep_r2 <= keep_r1;

  // Frequency estimator
  logic fe_sat_valid;
  logic fe_busy;
  logic signed [NPOL-1:0][CAR_PHASE_W-1:0] delta;
  logic [NPOL-1:0] sat_fe;

  hd_carrier_fe #(
      .Z_STAGE   (ROT_STAGES),
      .LOAD_STAGE(INTEG_STAGE)
  ) u_fe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_en   (i_test_en),
      .i_en        (i_en),
      .i_valid     (i_valid),
      .i_fe_ctl    (fe_ctl_0),
      .i_open_valid(pipe_valid[FE_OPEN_STAGE]),
      .i_z         (o_z),
      .o_sat       (sat_fe),
      .o_sat_valid (fe_sat_valid),
      .o_delta     (delta),
      .o_busy      (fe_busy)
  );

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
        .DEC_STAGES(DEC_STAGES),
        .PUSH_STAGE(PIPE_STAGES)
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
        .i_clk_src         (clk_src),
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
        .i_src_pop         (i_dfe_valid),
        .i_reload          (reload_r1),
        .i_open            (open_r1),
        .i_restart_base    (restart_r[INTEG_STAGE]),
        .i_keep            (keep_r2[p]),
        .i_restart_phase   (restart_r[4]),
        .i_load            (load_r1),
        .i_delta           (delta[p]),
        .i_kp              (kp_r1),
        .i_ki              (ki_r1),
        .i_kf              (kf_r1),
        .i_freq_init       (freq_init_r),
        .i_freq_reset      (i_cfg.freq_init),
        .i_fd_order        (fd_cfg_ring.order),
        .i_fd_ring_width   (ring_width_r),
        .i_fd_span         (fd_cfg_age.span),
        .i_fd_mode_age     (mode_r[AGE_STAGE]),
        .i_fd_restart_age  (restart_r[AGE_STAGE]),
        .i_push_mode       (mode_r[PIPE_STAGES]),
        .i_push_quiet      (quiet_r[PIPE_STAGES]),
        .i_dd_order        (dd_order),
        .i_dd_weight       (dd_weight),
        .i_y               (i_y[p]),
        .i_dec             (i_dec[p]),
        .i_dec_err         (i_dec_err[p]),
        .i_dfe_z           (i_dfe_z[p]),
        .o_z               (o_z[p]),
        .o_sat_rot         (sat_rot[p]),
        .o_sat_loop        (sat_loop[p]),
        .o_err             (o_err[p]),
        .o_z_back          (z_back[p]),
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
  assign o_sat_fe = sat_fe & {NPOL{fe_sat_valid}};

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

  // Symbols arrive at least one slot apart, which the loop filter relies on
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> gap_r == 2'(SLOT_CYCLES - 1))
  else $error("hd_carrier: symbols closer than %0d cycles", SLOT_CYCLES);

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

  // The turned-back section output takes the equalizer output of its own symbol
  logic [7:0] src_count_r[SLOT_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      src_count_r[symbol_ptr] <= i_meta.count[7:0];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_src_valid |-> src_count_r[src_ptr] == o_src_meta.count[7:0])
  else
    $error("hd_carrier: equalizer output of symbol %0d not held for its source", o_src_meta.count);

  // The estimate of a stage is written before the load symbol reaches the integrator
  logic [INTEG_STAGE:1] load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
    end else begin
      load_r <= {load_r[INTEG_STAGE-1:1], i_valid & fe_ctl_0.load} & pipe_valid[INTEG_STAGE-1:0];
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pipe_valid_r[INTEG_STAGE] && load_r[INTEG_STAGE]) |-> !fe_busy)
  else $error("hd_carrier: frequency estimate not ready for the load symbol");

  // The loop delay stays within eight symbols, and a push precedes the pop of its entry
  assert property (@(posedge i_clk) D_CAR <= 8 && PIPE_STAGES < D_CAR * SLOT_CYCLES)
  else $error("hd_carrier: loop delay of %0d symbols does not hold", D_CAR);
`endif

endmodule
