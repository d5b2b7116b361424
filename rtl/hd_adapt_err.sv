// Adaptation error and step

module hd_adapt_err
  import hd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_test_en,
    input  logic                             i_en,
    input  step_t                            i_step_whiten,
    input  step_t                            i_step_cma,
    input  step_t                            i_step_sag,
    input  step_t                            i_step_dd,
    input  step_t                            i_step_track,
    input  order_t                           i_order,
    input  eq_mode_e                         i_mode,
    input  logic                             i_track,
    input  logic                             i_slot_valid,
    input  logic      [                 1:0] i_slot_phase,
    input  logic      [ADAPT_CTRL_IDX_W-1:0] i_slot_index,
    input  logic                             i_y_valid,
    input  cplx_t     [            NPOL-1:0] i_y,
    input  logic      [     ADAPT_TAG_W-1:0] i_y_count,
    input  logic                             i_err_valid,
    input  cplx_t     [            NPOL-1:0] i_err,
    input  logic      [     ADAPT_TAG_W-1:0] i_err_count,
    input  logic      [     ADAPT_TAG_W-1:0] i_read_count,
    output logic                             o_read_valid,
    output logic                             o_read_update,
    output logic                             o_read_whiten,
    output lane_eps_t [            NPOL-1:0] o_read_eps,
    output logic      [            NPOL-1:0] o_sat
);

  localparam int SYM_IDX_W = ADAPT_SYM_IDX_W;
  localparam int ERR_IDX_W = $clog2(ADAPT_ERR_DEPTH);
  localparam int TAG_W = ADAPT_TAG_W;
  localparam int T_W = ADAPT_ERR_W + 4;
  localparam int U_W = ADAPT_LANE_EPS_W + 3;
  localparam int WIDE_W = T_W + ADAPT_EPS_GAIN + 1;
  localparam logic signed [U_W-1:0] U_MAX = U_W'(2 ** (U_W - 1) - 1);
  localparam logic signed [U_W-1:0] U_MIN = U_W'(-(2 ** (U_W - 1)));
  localparam logic signed [U_W-1:0] EPS_MAX = U_W'(2 ** (ADAPT_LANE_EPS_W - 1) - 1);
  localparam logic signed [U_W-1:0] EPS_MIN = U_W'(-(2 ** (ADAPT_LANE_EPS_W - 1)));

  typedef logic signed [ADAPT_ERR_W-1:0] err_t;
  typedef logic signed [T_W-1:0] prod_t;
  typedef logic signed [U_W-1:0] wide_eps_t;

  typedef struct packed {
    eq_mode_e mode;
    order_t order;
    step_t step;
  } ctrl_t;

  typedef struct packed {
    adapt_err_t [NPOL-1:0] e;
    eq_mode_e mode;
    step_t step;
  } sym_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic whiten;
    logic update;
    lane_eps_t [NPOL-1:0] eps;
  } entry_t;

  logic clk_ctrl;
  logic clk_sym;
  logic clk_r;
  logic clk_t;
  logic clk_u;
  logic clk_file;

  ctrl_t [ADAPT_CTRL_DEPTH-1:0] ctrl_r;
  sym_t [ADAPT_SYM_DEPTH-1:0] sym_r;
  entry_t [ADAPT_ERR_DEPTH-1:0] file_r;
  logic [ADAPT_ERR_DEPTH-1:0] file_valid_r;

  ctrl_t ctrl_in;
  ctrl_t y_ctrl;
  step_t mode_step;

  // Output side, at its last stage
  logic d_vld_r;
  logic d_cma_r;
  cplx_t [NPOL-1:0] d_y;
  eq_mode_e d_mode;
  step_t d_step;
  logic [SYM_IDX_W-1:0] d_idx;
  adapt_err_t [NPOL-1:0] cma_err;

  // Error-side valid chain
  logic r_vld_r;
  logic t_vld_r;
  logic u_vld_r;
  logic r_upd_r;
  logic t_upd_r;
  logic u_upd_r;

  // Error side data
  sym_t sym_rd;
  adapt_err_t [NPOL-1:0] e_sel;
  adapt_err_t [NPOL-1:0] e_r;
  step_t r_step_r;
  logic r_whiten_r;
  logic [ERR_IDX_W-1:0] r_idx_r;
  logic [TAG_W-1:0] r_tag_r;
  logic [4:0] t_shift_r;
  prod_t [NPOL-1:0][1:0] t_r;
  logic t_whiten_r;
  logic [ERR_IDX_W-1:0] t_idx_r;
  logic [TAG_W-1:0] t_tag_r;
  wide_eps_t [NPOL-1:0][1:0] u_r;
  logic [NPOL-1:0] u_clip_r;
  logic u_whiten_r;
  logic [ERR_IDX_W-1:0] u_idx_r;
  logic [TAG_W-1:0] u_tag_r;
  lane_eps_t [NPOL-1:0] eps_new;
  logic [NPOL-1:0] eps_clip;
  logic [NPOL-1:0] sat_r;

  // Select the step of the mode, or the tracking step
  always_comb begin
    unique case (i_mode)
      EQ_WHITEN: mode_step = i_step_whiten;
      EQ_CMA:    mode_step = i_step_cma;
      EQ_SAG:    mode_step = i_step_sag;
      EQ_DD:     mode_step = i_step_dd;
      default:   mode_step = '0;
    endcase
    ctrl_in.mode  = i_mode;
    ctrl_in.order = i_order;
    ctrl_in.step  = (i_track && i_mode != EQ_HOLD) ? i_step_track : mode_step;
  end

  // Keep mode, order and step of each symbol from phase 1 of its slot
  hd_clock_gate u_gate_ctrl (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_slot_valid & (i_slot_phase == 2'd1)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_ctrl)
  );

  always_ff @(posedge clk_ctrl) begin
    if (i_slot_valid && i_slot_phase == 2'd1) begin
      ctrl_r[i_slot_index] <= ctrl_in;
    end
  end

  // The source of symbol n arrives 35 cycles after its slot starts (33 in the small build), after
  // phase 1 of slot n + 8, so the controls are kept for 16 slots
  assign y_ctrl = ctrl_r[i_y_count[ADAPT_CTRL_IDX_W-1:0]];

  // Square the output, form its CMA error and pass it on with its controls
  hd_adapt_cma u_cma (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_y_valid(i_y_valid),
      .i_y      (i_y),
      .i_y_idx  (i_y_count[SYM_IDX_W-1:0]),
      .i_mode   (y_ctrl.mode),
      .i_order  (y_ctrl.order),
      .i_step   (y_ctrl.step),
      .o_valid  (d_vld_r),
      .o_cma    (d_cma_r),
      .o_y      (d_y),
      .o_mode   (d_mode),
      .o_step   (d_step),
      .o_idx    (d_idx),
      .o_cma_err(cma_err)
  );

  // Queue the output-side error of each symbol until its derotated error arrives
  hd_clock_gate u_gate_sym (
      .i_clk    (i_clk),
      .i_en     ((i_en & d_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_sym)
  );

  always_ff @(posedge clk_sym) begin
    if (d_vld_r) begin
      for (int p = 0; p < NPOL; p++) begin
        if (d_mode == EQ_WHITEN) begin
          sym_r[d_idx].e[p].re <= ADAPT_ERR_W'(d_y[p].re);
          sym_r[d_idx].e[p].im <= ADAPT_ERR_W'(d_y[p].im);
        end else if (d_cma_r) begin
          sym_r[d_idx].e[p] <= cma_err[p];
        end else begin
          sym_r[d_idx].e[p] <= '0;
        end
      end
      sym_r[d_idx].mode <= d_mode;
      sym_r[d_idx].step <= d_step;
    end
  end

  // Select the error of the mode
  assign sym_rd = sym_r[i_err_count[SYM_IDX_W-1:0]];

  function automatic err_t stop_and_go(smp_t dd, err_t cma);
    return (dd[SMP_W-1] == cma[ADAPT_ERR_W-1]) ? ADAPT_ERR_W'(dd) : '0;
  endfunction

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      unique case (sym_rd.mode)
        EQ_WHITEN, EQ_CMA: e_sel[p] = sym_rd.e[p];
        EQ_SAG: begin
          e_sel[p].re = stop_and_go(i_err[p].re, sym_rd.e[p].re);
          e_sel[p].im = stop_and_go(i_err[p].im, sym_rd.e[p].im);
        end
        EQ_DD: begin
          e_sel[p].re = ADAPT_ERR_W'(i_err[p].re);
          e_sel[p].im = ADAPT_ERR_W'(i_err[p].im);
        end
        default: e_sel[p] = '0;
      endcase
    end
  end

  // Error-side valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_vld_r <= 1'b0;
      t_vld_r <= 1'b0;
      u_vld_r <= 1'b0;
      r_upd_r <= 1'b0;
      t_upd_r <= 1'b0;
      u_upd_r <= 1'b0;
    end else if (i_en) begin
      r_vld_r <= i_err_valid;
      t_vld_r <= r_vld_r;
      u_vld_r <= t_vld_r;
      r_upd_r <= i_err_valid & (sym_rd.mode != EQ_HOLD);
      t_upd_r <= r_upd_r;
      u_upd_r <= t_upd_r;
    end
  end

  // Stage clock gates of the error side
  hd_clock_gate u_gate_r (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_err_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_r)
  );

  hd_clock_gate u_gate_t (
      .i_clk    (i_clk),
      .i_en     ((i_en & r_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_t)
  );

  hd_clock_gate u_gate_u (
      .i_clk    (i_clk),
      .i_en     ((i_en & t_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_u)
  );

  // Register the selected error
  always_ff @(posedge clk_r) begin
    e_r        <= (sym_rd.mode == EQ_HOLD) ? '0 : e_sel;
    r_step_r   <= (sym_rd.mode == EQ_HOLD) ? '0 : sym_rd.step;
    r_whiten_r <= sym_rd.mode == EQ_WHITEN;
    r_idx_r    <= i_err_count[ERR_IDX_W-1:0];
    r_tag_r    <= i_err_count[TAG_W-1:0];
  end

  // Apply the mantissa
  always_ff @(posedge clk_t) begin
    for (int p = 0; p < NPOL; p++) begin
      t_r[p][0] <= T_W'(e_r[p].re) * $signed({1'b0, r_step_r.mant});
      t_r[p][1] <= T_W'(e_r[p].im) * $signed({1'b0, r_step_r.mant});
    end
    t_shift_r <= r_step_r.shift;
    t_whiten_r <= r_whiten_r;
    t_idx_r <= r_idx_r;
    t_tag_r <= r_tag_r;
  end

  // Shift t * 2^17 right, keeping two bits below eps for rounding, clamped to 20 bits
  function automatic wide_eps_t shift_clamp(prod_t t, logic [4:0] shift, output logic clip);
    logic signed [WIDE_W-1:0] wide;
    wide = (WIDE_W'(t) <<< (ADAPT_EPS_GAIN + 1)) >>> shift;
    clip = (wide > WIDE_W'(U_MAX)) || (wide < WIDE_W'(U_MIN));
    if (wide > WIDE_W'(U_MAX)) begin
      return U_MAX;
    end else if (wide < WIDE_W'(U_MIN)) begin
      return U_MIN;
    end
    return U_W'(wide);
  endfunction

  always_ff @(posedge clk_u) begin
    for (int p = 0; p < NPOL; p++) begin
      logic clip_re;
      logic clip_im;
      u_r[p][0]   <= shift_clamp(t_r[p][0], t_shift_r, clip_re);
      u_r[p][1]   <= shift_clamp(t_r[p][1], t_shift_r, clip_im);
      u_clip_r[p] <= clip_re | clip_im;
    end
    u_whiten_r <= t_whiten_r;
    u_idx_r <= t_idx_r;
    u_tag_r <= t_tag_r;
  end

  // Round to eps at twice the step of t * 2^16 and saturate
  function automatic logic signed [ADAPT_LANE_EPS_W-1:0] round_eps(wide_eps_t u, output logic clip);
    logic signed [U_W-1:0] quarter;
    quarter = U_W'(((U_W + 1)'(u) + (U_W + 1)'(2)) >>> 2);
    clip = (quarter > EPS_MAX) || (quarter < EPS_MIN);
    if (quarter > EPS_MAX) begin
      return ADAPT_LANE_EPS_W'(EPS_MAX);
    end else if (quarter < EPS_MIN) begin
      return ADAPT_LANE_EPS_W'(EPS_MIN);
    end
    return ADAPT_LANE_EPS_W'(quarter);
  endfunction

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      logic clip_re;
      logic clip_im;
      eps_new[p].re = round_eps(u_r[p][0], clip_re);
      eps_new[p].im = round_eps(u_r[p][1], clip_im);
      eps_clip[p]   = u_clip_r[p] | clip_re | clip_im;
    end
  end

  // Write the scaled error into the entry of its symbol
  hd_clock_gate u_gate_file (
      .i_clk    (i_clk),
      .i_en     ((i_en & u_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_file)
  );

  always_ff @(posedge clk_file) begin
    if (u_vld_r) begin
      file_r[u_idx_r].tag <= u_tag_r;
      file_r[u_idx_r].whiten <= u_whiten_r;
      file_r[u_idx_r].update <= u_upd_r;
      file_r[u_idx_r].eps <= u_upd_r ? eps_new : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      file_valid_r <= '0;
      sat_r <= '0;
    end else if (i_en) begin
      if (u_vld_r) begin
        file_valid_r[u_idx_r] <= 1'b1;
      end
      sat_r <= (u_vld_r && u_upd_r) ? eps_clip : '0;
    end
  end

  assign o_sat = sat_r;

  // Read the entry of the next update slot in phase 3 of the slot before
  // The entry of symbol n is written 44 cycles after its slot starts (42 in the small build), and
  // phase 3 of slot n + D_ADAPT - 1 starts no earlier than 47 cycles after it, so the read never
  // meets the write of its own entry.
  entry_t read_entry;
  logic read_now;
  logic clk_read;
  logic read_valid_r;
  logic read_update_r;
  logic read_whiten_r;
  lane_eps_t [NPOL-1:0] read_eps_r;

  assign read_now   = i_en & i_slot_valid & (i_slot_phase == 2'd3);
  assign read_entry = file_r[i_read_count[ERR_IDX_W-1:0]];

  hd_clock_gate u_gate_read (
      .i_clk    (i_clk),
      .i_en     (read_now | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_read)
  );

  always_ff @(posedge clk_read) begin
    read_update_r <= read_entry.update;
    read_whiten_r <= read_entry.whiten;
    read_eps_r    <= read_entry.eps;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else if (read_now) begin
      read_valid_r <= file_valid_r[i_read_count[ERR_IDX_W-1:0]] &
          (read_entry.tag == i_read_count[TAG_W-1:0]);
    end
  end

  assign o_read_valid  = read_valid_r;
  assign o_read_update = read_update_r;
  assign o_read_whiten = read_whiten_r;
  assign o_read_eps    = read_eps_r;

`ifndef SYNTHESIS
  // Assertions
  a_error_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |-> !r_vld_r && !t_vld_r);

  // Count of the symbol in each queue entry
  logic [ADAPT_SYM_DEPTH-1:0][TAG_W-1:0] sym_tag_r;
  logic [TAG_W-1:0] d_tag_r;
  logic [TAG_W-1:0] c_tag_r;
  logic [TAG_W-1:0] b_tag_r;
  logic [TAG_W-1:0] a_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      a_tag_r <= i_y_count;
      b_tag_r <= a_tag_r;
      c_tag_r <= b_tag_r;
      d_tag_r <= c_tag_r;
      if (d_vld_r) begin
        sym_tag_r[d_idx] <= d_tag_r;
      end
    end
  end

  a_error_after_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_err_valid |-> sym_tag_r[i_err_count[SYM_IDX_W-1:0]] == i_err_count[TAG_W-1:0]);
`endif

endmodule
