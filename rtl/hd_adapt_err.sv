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
  localparam int K_W = 25;
  localparam int P_W = 34;
  localparam int Q_W = 23;
  localparam int CMA_PART_W = Q_W + 9;
  localparam int CMA_W = SMP_W + Q_W + 1;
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
    err_t re;
    err_t im;
  } cerr_t;

  typedef struct packed {
    cerr_t [NPOL-1:0] e;
    eq_mode_e mode;
    step_t step;
  } sym_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic whiten;
    logic update;
    lane_eps_t [NPOL-1:0] eps;
  } entry_t;

  typedef struct packed {
    logic signed [CMA_PART_W-1:0] hi;
    logic signed [CMA_PART_W-1:0] lo;
  } cma_part_t;

  logic clk_ctrl;
  logic clk_a;
  logic clk_cma_b;
  logic clk_cma_c;
  logic clk_cma_d;
  logic clk_b;
  logic clk_c;
  logic clk_d;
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

  // Output-side valid chain
  logic a_vld_r;
  logic b_vld_r;
  logic c_vld_r;
  logic d_vld_r;
  logic a_cma_r;
  logic b_cma_r;
  logic c_cma_r;
  logic d_cma_r;

  // Error-side valid chain
  logic r_vld_r;
  logic t_vld_r;
  logic u_vld_r;
  logic r_upd_r;
  logic t_upd_r;
  logic u_upd_r;

  logic y_cma;
  logic y_pass;

  // Pass data of the output side
  typedef struct packed {
    cplx_t [NPOL-1:0] y;
    eq_mode_e mode;
    step_t step;
    logic [SYM_IDX_W-1:0] idx;
  } pass_t;

  pass_t a_r;
  pass_t b_r;
  pass_t c_r;
  pass_t d_r;
  logic signed [K_W-1:0] k_a_r;
  logic [NPOL-1:0][P_W-1:0] power_sum_r;
  logic [NPOL-1:0][P_W-1:0] power_carry_r;
  logic signed [NPOL-1:0][Q_W-1:0] q_c_r;
  cma_part_t [NPOL-1:0][1:0] cma_d_r;
  cerr_t [NPOL-1:0] cma_err;

  // Error side data
  sym_t sym_rd;
  cerr_t [NPOL-1:0] e_sel;
  cerr_t [NPOL-1:0] e_r;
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
  assign y_pass = i_y_valid & (y_ctrl.mode != EQ_HOLD);
  assign y_cma  = i_y_valid & ((y_ctrl.mode == EQ_CMA) | (y_ctrl.mode == EQ_SAG));

  // Output-side valid chain, every symbol writes its queue entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_vld_r <= 1'b0;
      b_vld_r <= 1'b0;
      c_vld_r <= 1'b0;
      d_vld_r <= 1'b0;
      a_cma_r <= 1'b0;
      b_cma_r <= 1'b0;
      c_cma_r <= 1'b0;
      d_cma_r <= 1'b0;
    end else if (i_en) begin
      a_vld_r <= i_y_valid;
      b_vld_r <= a_vld_r;
      c_vld_r <= b_vld_r;
      d_vld_r <= c_vld_r;
      a_cma_r <= y_cma;
      b_cma_r <= a_cma_r;
      c_cma_r <= b_cma_r;
      d_cma_r <= c_cma_r;
    end
  end

  // Stage clock gates of the output side
  hd_clock_gate u_gate_a (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_y_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_a)
  );

  hd_clock_gate u_gate_b (
      .i_clk    (i_clk),
      .i_en     ((i_en & a_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_b)
  );

  hd_clock_gate u_gate_c (
      .i_clk    (i_clk),
      .i_en     ((i_en & b_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_c)
  );

  hd_clock_gate u_gate_d (
      .i_clk    (i_clk),
      .i_en     ((i_en & c_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_d)
  );

  hd_clock_gate u_gate_cma_b (
      .i_clk    (i_clk),
      .i_en     ((i_en & a_cma_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cma_b)
  );

  hd_clock_gate u_gate_cma_c (
      .i_clk    (i_clk),
      .i_en     ((i_en & b_cma_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cma_c)
  );

  hd_clock_gate u_gate_cma_d (
      .i_clk    (i_clk),
      .i_en     ((i_en & c_cma_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cma_d)
  );

  // Register the output and the radius offset, zero y for a held symbol
  always_ff @(posedge clk_a) begin
    a_r.y    <= y_pass ? i_y : '0;
    a_r.mode <= y_ctrl.mode;
    a_r.step <= y_ctrl.step;
    a_r.idx  <= i_y_count[SYM_IDX_W-1:0];
    k_a_r    <= K_W'(2 ** (ADAPT_CMA_Q_SHIFT - 1)) - K_W'(CMA_R2[int'(y_ctrl.order)]);
  end

  always_ff @(posedge clk_b) begin
    b_r <= a_r;
  end

  // Square both parts and add the radius offset in carry-save form
  for (genvar p = 0; p < NPOL; p++) begin : g_power
    logic [P_W-1:0] sum;
    logic [P_W-1:0] carry;

    hd_adapt_square #(
        .W      (SMP_W),
        .N_VALUE(2),
        .SUM_W  (P_W),
        .OFFSET (1'b1)
    ) u_square (
        .i_values({a_r.y[p].re, a_r.y[p].im}),
        .i_offset(P_W'(k_a_r)),
        .o_sum   (sum),
        .o_carry (carry)
    );

    always_ff @(posedge clk_cma_b) begin
      power_sum_r[p]   <= sum;
      power_carry_r[p] <= carry;
    end
  end

  // Resolve the power and round off ten bits
  always_ff @(posedge clk_c) begin
    c_r <= b_r;
  end

  always_ff @(posedge clk_cma_c) begin
    for (int p = 0; p < NPOL; p++) begin
      logic signed [P_W-1:0] power;
      power = power_sum_r[p] + power_carry_r[p];
      q_c_r[p] <= Q_W'(power >>> ADAPT_CMA_Q_SHIFT);
    end
  end

  // Multiply y by Q from 8-bit halves of y
  function automatic cma_part_t cma_multiply(smp_t value, logic signed [Q_W-1:0] q);
    cma_part_t part;
    part.hi = CMA_PART_W'($signed(value[SMP_W-1:8])) * CMA_PART_W'(q);
    part.lo = CMA_PART_W'($signed({1'b0, value[7:0]})) * CMA_PART_W'(q);
    return part;
  endfunction

  always_ff @(posedge clk_d) begin
    d_r <= c_r;
  end

  always_ff @(posedge clk_cma_d) begin
    for (int p = 0; p < NPOL; p++) begin
      cma_d_r[p][0] <= cma_multiply(c_r.y[p].re, signed'(q_c_r[p]));
      cma_d_r[p][1] <= cma_multiply(c_r.y[p].im, signed'(q_c_r[p]));
    end
  end

  // Combine and round the CMA error
  function automatic err_t cma_round(cma_part_t part);
    logic signed [CMA_W-1:0] full;
    full = (CMA_W'(part.hi) <<< 8) + CMA_W'(part.lo) + CMA_W'(2 ** (ADAPT_CMA_SHIFT - 1));
    return ADAPT_ERR_W'(full >>> ADAPT_CMA_SHIFT);
  endfunction

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      cma_err[p].re = cma_round(cma_d_r[p][0]);
      cma_err[p].im = cma_round(cma_d_r[p][1]);
    end
  end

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
        if (d_r.mode == EQ_WHITEN) begin
          sym_r[d_r.idx].e[p].re <= ADAPT_ERR_W'(d_r.y[p].re);
          sym_r[d_r.idx].e[p].im <= ADAPT_ERR_W'(d_r.y[p].im);
        end else if (d_cma_r) begin
          sym_r[d_r.idx].e[p] <= cma_err[p];
        end else begin
          sym_r[d_r.idx].e[p] <= '0;
        end
      end
      sym_r[d_r.idx].mode <= d_r.mode;
      sym_r[d_r.idx].step <= d_r.step;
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
  a_symbol_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_y_valid |-> !a_vld_r);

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
        sym_tag_r[d_r.idx] <= d_tag_r;
      end
    end
  end

  a_error_after_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_err_valid |-> sym_tag_r[i_err_count[SYM_IDX_W-1:0]] == i_err_count[TAG_W-1:0]);
`endif

endmodule
