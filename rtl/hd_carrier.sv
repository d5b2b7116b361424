// Carrier recovery

module hd_carrier
  import hd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_test_en,
    input  logic                          i_en,
    input  cfg_carrier_t                  i_cfg,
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
    output logic         [NPOL-1:0]       o_sat_err
);

  localparam int ROT_STAGES = 10;
  localparam int DEC_STAGES = 3;
  localparam int PUSH_STAGE = 2;
  localparam int LOOP_STAGE = 3;
  localparam int STORE_STAGE = 7;
  localparam int SLOT_CYCLES = 4;

  // Active configuration
  logic load_cfg;
  logic reload;
  logic loop_en_r;
  logic freeze_r;
  step_t kp_r;
  step_t ki_r;
  logic signed [23:0] freq_init_r;
  logic loop_on_sel;
  step_t kp_sel;
  step_t ki_sel;
  logic clk_cfg;
  logic unused_cfg;

  // Frequency detector fields are reserved
  assign unused_cfg = ^{i_cfg.fd_en, i_cfg.kf, i_cfg.fd_span, i_cfg.fd_ring_tol};

  assign load_cfg = i_valid & i_meta.tag;

  // Reload the integrator only for a new start frequency, so other commits keep the tracked value
  assign reload = load_cfg & (i_cfg.freq_init != freq_init_r);
  assign loop_on_sel = load_cfg ? (i_cfg.loop_en & ~i_cfg.freeze) : (loop_en_r & ~freeze_r);
  assign kp_sel = load_cfg ? i_cfg.kp : kp_r;
  assign ki_sel = load_cfg ? i_cfg.ki : ki_r;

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
      freq_init_r <= i_cfg.freq_init;
    end
  end

  // Stage valids
  logic [  ROT_STAGES:1] rot_valid_r;
  logic [ROT_STAGES-1:0] rot_valid;
  logic [  DEC_STAGES:1] dec_valid_r;
  logic [DEC_STAGES-1:0] dec_valid;

  assign rot_valid = {rot_valid_r[ROT_STAGES-1:1], i_valid};
  assign dec_valid = {dec_valid_r[DEC_STAGES-1:1], i_dec_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_valid_r <= '0;
      dec_valid_r <= '0;
    end else begin
      rot_valid_r <= rot_valid;
      dec_valid_r <= dec_valid;
    end
  end

  // Clock gates
  logic [ROT_STAGES:1] clk_rot;
  logic [DEC_STAGES:1] clk_dec;
  logic clk_queue;
  logic clk_store;
  logic queue_pop;
  logic queue_push;
  logic store_push;
  logic store_pop;

  assign queue_pop  = i_valid;
  assign queue_push = dec_valid_r[PUSH_STAGE];
  assign store_push = rot_valid_r[STORE_STAGE];
  assign store_pop  = i_dec_valid;

  for (genvar s = 1; s <= ROT_STAGES; s++) begin : g_gate_rot
    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & rot_valid[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_rot[s])
    );
  end

  for (genvar s = 1; s <= DEC_STAGES; s++) begin : g_gate_dec
    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & dec_valid[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_dec[s])
    );
  end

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

  // Meta travels with the symbol
  meta_t [ROT_STAGES:1] rot_meta_all;
  meta_t [DEC_STAGES:1] dec_meta_all;

  for (genvar s = 1; s <= ROT_STAGES; s++) begin : g_rot_meta
    meta_t meta_q;
    if (s == 1) begin : g_first
      always_ff @(posedge clk_rot[s]) begin
        meta_q <= i_meta;
      end
    end else begin : g_next
      always_ff @(posedge clk_rot[s]) begin
        meta_q <= g_rot_meta[s-1].meta_q;
      end
    end
    assign rot_meta_all[s] = meta_q;
  end

  for (genvar s = 1; s <= DEC_STAGES; s++) begin : g_dec_meta
    meta_t meta_q;
    if (s == 1) begin : g_first
      always_ff @(posedge clk_dec[s]) begin
        meta_q <= i_dec_meta;
      end
    end else begin : g_next
      always_ff @(posedge clk_dec[s]) begin
        meta_q <= g_dec_meta[s-1].meta_q;
      end
    end
    assign dec_meta_all[s] = meta_q;
  end

  // One loop per polarization
  logic [NPOL-1:0] sat_rot_r;
  logic [NPOL-1:0] sat_loop_r;
  logic [NPOL-1:0] sat_err_r;
  logic [NPOL-1:0][23:0] freq;
  logic [NPOL-1:0][15:0] phase;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    hd_carrier_loop #(
        .ROT_STAGES(ROT_STAGES),
        .DEC_STAGES(DEC_STAGES)
    ) u_loop (
        .i_rst_n     (i_rst_n),
        .i_clk_rot   (clk_rot),
        .i_clk_dec   (clk_dec),
        .i_clk_queue (clk_queue),
        .i_clk_store (clk_store),
        .i_pop       (queue_pop),
        .i_push      (queue_push),
        .i_store_push(store_push),
        .i_store_pop (store_pop),
        .i_reload    (reload),
        .i_loop_on   (loop_on_sel),
        .i_kp        (kp_sel),
        .i_ki        (ki_sel),
        .i_freq_init (freq_init_r),
        .i_freq_reset(i_cfg.freq_init),
        .i_pop_count (i_meta.count[7:0]),
        .i_push_count(dec_meta_all[PUSH_STAGE].count[7:0]),
        .i_y         (i_y[p]),
        .i_dec       (i_dec[p]),
        .i_dec_err   (i_dec_err[p]),
        .o_z         (o_z[p]),
        .o_sat_rot   (sat_rot_r[p]),
        .o_sat_loop  (sat_loop_r[p]),
        .o_err       (o_err[p]),
        .o_sat_err   (sat_err_r[p]),
        .o_freq      (freq[p]),
        .o_phase     (phase[p])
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
  assign o_meta = rot_meta_all[ROT_STAGES];
  assign o_err_valid = dec_valid_r[DEC_STAGES];
  assign o_err_meta = dec_meta_all[DEC_STAGES];
  assign o_sat_rot = sat_rot_r & {NPOL{rot_valid_r[ROT_STAGES]}};
  assign o_sat_loop = sat_loop_r & {NPOL{rot_valid_r[LOOP_STAGE]}};
  assign o_sat_err = sat_err_r & {NPOL{dec_valid_r[DEC_STAGES]}};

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
`endif

endmodule
