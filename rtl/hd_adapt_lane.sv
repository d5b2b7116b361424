// Tap bank with update lane

module hd_adapt_lane
  import hd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_test_en,
    input  logic                           i_en,
    input  lane_op_e                       i_op,
    input  logic        [             1:0] i_phase,
    input  lane_x_t                        i_x,
    input  logic signed [ADAPT_LANE_X_W:0] i_x_diff,
    input  eps_digits_t                    i_eps_digits,
    input  logic        [             3:0] i_leak_shift,
    input  logic                           i_init_we,
    input  ctap_t       [        FOLD-1:0] i_init_taps,
    input  logic                           i_host_we,
    input  logic        [             1:0] i_host_idx,
    input  ctap_t                          i_host_data,
    output ctap_t       [        FOLD-1:0] o_taps,
    output logic                           o_written,
    output logic                           o_sat
);

  localparam int EXTRA_W = ADAPT_LANE_ACC_W - TAP_W;
  localparam int SAMPLE_W = ADAPT_LANE_X_W + 1;
  localparam int PICK_W = SAMPLE_W + 1;
  localparam int SUM_W = ADAPT_LANE_EPS_W + ADAPT_LANE_X_W + 1;
  localparam int DELTA_W = SUM_W - ADAPT_LANE_SHIFT;
  localparam int NEXT_W = ADAPT_LANE_ACC_W + 1;
  localparam int N_PICK_ROW = ADAPT_DIGITS + 1;
  localparam int N_TERM_ROW = N_PICK_ROW + 2;
  localparam logic signed [NEXT_W-1:0] ACC_MAX = NEXT_W'(2 ** (ADAPT_LANE_ACC_W - 1) - 1);
  localparam logic signed [NEXT_W-1:0] ACC_MIN = NEXT_W'(-(2 ** (ADAPT_LANE_ACC_W - 1)));

  typedef logic signed [ADAPT_LANE_ACC_W-1:0] acc_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [N_PICK_ROW-1:0][SUM_W-1:0] pick_rows_t;

  // Sum of the sign offsets of the rows of one product
  function automatic logic [SUM_W-1:0] pick_offset();
    logic [SUM_W-1:0] offset;
    offset = '0;
    for (int j = 0; j < ADAPT_DIGITS; j++) begin
      offset = offset - (SUM_W'(1) << (PICK_W - 1 + 2 * j));
    end
    return offset;
  endfunction

  // Bits that the picked rows of one product can set
  function automatic logic [N_PICK_ROW-1:0][SUM_W-1:0] pick_mask();
    logic [N_PICK_ROW-1:0][SUM_W-1:0] mask;
    mask = '0;
    for (int j = 0; j < ADAPT_DIGITS; j++) begin
      mask[j] = SUM_W'({PICK_W{1'b1}}) << (2 * j);
      mask[ADAPT_DIGITS][2*j] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [N_PICK_ROW-1:0][SUM_W-1:0] PICK_MASK = pick_mask();

  // Offsets of both products of a part and the rounding of the product shift
  localparam logic [SUM_W-1:0] TERM_CONSTANT = 2 * pick_offset() + SUM_W'(2 ** (ADAPT_LANE_SHIFT - 1));

  logic clk_ctl;
  logic clk_part;
  logic clk_delta;
  logic clk_store;

  lane_op_e op2_r;
  lane_op_e op3_r;
  logic [1:0] phase2_r;
  logic [1:0] phase3_r;

  pick_rows_t shared_rows;
  pick_rows_t re_rows;
  pick_rows_t im_rows;
  logic [SUM_W-1:0] shared_sum;
  logic [SUM_W-1:0] shared_carry;
  logic [SUM_W-1:0] re_sum;
  logic [SUM_W-1:0] re_carry;
  logic [SUM_W-1:0] im_sum;
  logic [SUM_W-1:0] im_carry;
  logic [SUM_W-1:0] re_sum_r;
  logic [SUM_W-1:0] re_carry_r;
  logic [SUM_W-1:0] im_sum_r;
  logic [SUM_W-1:0] im_carry_r;
  delta_t delta_re_r;
  delta_t delta_im_r;

  acc_t [FOLD-1:0] re_r;
  acc_t [FOLD-1:0] im_r;
  acc_t next_re;
  acc_t next_im;
  logic clip_re;
  logic clip_im;
  logic lane_we;
  logic host_hit;
  logic sat_r;

  // Operation pipeline
  hd_clock_gate u_gate_ctl (
      .i_clk(i_clk),
      .i_en     ((i_en & ((i_op != LANE_NONE) | (op2_r != LANE_NONE) | (op3_r != LANE_NONE)))
                 | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk(clk_ctl)
  );

  always_ff @(posedge clk_ctl) begin
    if (!i_rst_n) begin
      op2_r    <= LANE_NONE;
      op3_r    <= LANE_NONE;
      phase2_r <= '0;
      phase3_r <= '0;
    end else begin
      op2_r    <= i_op;
      op3_r    <= op2_r;
      phase2_r <= i_phase;
      phase3_r <= phase2_r;
    end
  end

  // Multiplier stage clock gates, open only for an update
  hd_clock_gate u_gate_part (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_op == LANE_UPDATE)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_part)
  );

  hd_clock_gate u_gate_delta (
      .i_clk    (i_clk),
      .i_en     ((i_en & (op2_r == LANE_UPDATE)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_delta)
  );

  // Form eps * conj(x) from three products
  // With eps = a + jb and x = c + jd, the real part is a(c-d) + (a+b)d and the imaginary part
  // a(c-d) + (b-a)c. hd_adapt recodes the three factors into radix-4 digits once per slot.
  function automatic pick_rows_t pick(booth_t [ADAPT_DIGITS-1:0] digits, sample_t sample);
    pick_rows_t rows;
    logic [SUM_W-1:0] negate;
    negate = '0;
    for (int j = 0; j < ADAPT_DIGITS; j++) begin
      logic [PICK_W-1:0] magnitude;
      logic [PICK_W-1:0] picked;
      if (digits[j].two) begin
        magnitude = PICK_W'(sample) << 1;
      end else if (digits[j].one) begin
        magnitude = PICK_W'(sample);
      end else begin
        magnitude = '0;
      end
      picked = magnitude ^ {PICK_W{digits[j].neg}};
      // Flip the sign bit instead of extending it. The constant row takes the offsets back.
      rows[j] = SUM_W'({~picked[PICK_W-1], picked[PICK_W-2:0]}) << (2 * j);
      negate[2*j] = digits[j].neg;
    end
    rows[ADAPT_DIGITS] = negate;
    return rows;
  endfunction

  assign shared_rows = pick(i_eps_digits.shared, i_x_diff);
  assign re_rows = pick(i_eps_digits.re_term, sample_t'(i_x.im));
  assign im_rows = pick(i_eps_digits.im_term, sample_t'(i_x.re));

  hd_csa #(
      .N_ROW   (N_PICK_ROW),
      .W       (SUM_W),
      .ROW_MASK(PICK_MASK)
  ) u_csa_shared (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   (shared_rows),
      .o_sum    (shared_sum),
      .o_carry  (shared_carry)
  );

  hd_csa #(
      .N_ROW   (N_TERM_ROW),
      .W       (SUM_W),
      .ROW_MASK({PICK_MASK, {2{{SUM_W{1'b1}}}}}),
      .CONSTANT(TERM_CONSTANT)
  ) u_csa_re (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   ({re_rows, shared_sum, shared_carry}),
      .o_sum    (re_sum),
      .o_carry  (re_carry)
  );

  hd_csa #(
      .N_ROW   (N_TERM_ROW),
      .W       (SUM_W),
      .ROW_MASK({PICK_MASK, {2{{SUM_W{1'b1}}}}}),
      .CONSTANT(TERM_CONSTANT)
  ) u_csa_im (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   ({im_rows, shared_sum, shared_carry}),
      .o_sum    (im_sum),
      .o_carry  (im_carry)
  );

  always_ff @(posedge clk_part) begin
    re_sum_r   <= re_sum;
    re_carry_r <= re_carry;
    im_sum_r   <= im_sum;
    im_carry_r <= im_carry;
  end

  // Resolve the carry-save sums and round off the product shift
  always_ff @(posedge clk_delta) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    sum_re = re_sum_r + re_carry_r;
    sum_im = im_sum_r + im_carry_r;
    delta_re_r <= DELTA_W'(sum_re >>> ADAPT_LANE_SHIFT);
    delta_im_r <= DELTA_W'(sum_im >>> ADAPT_LANE_SHIFT);
  end

  // Leak, subtract and saturate one part
  function automatic acc_t step_part(acc_t value, delta_t delta, logic [3:0] leak_shift,
                                     output logic clip);
    logic signed [NEXT_W-1:0] leak;
    logic signed [NEXT_W-1:0] next;
    leak = (leak_shift == '0) ? '0 : NEXT_W'(value >>> leak_shift);
    next = NEXT_W'(value) - leak - NEXT_W'(delta);
    clip = next[NEXT_W-1] != next[NEXT_W-2];
    if (!clip) begin
      return ADAPT_LANE_ACC_W'(next);
    end
    return next[NEXT_W-1] ? ADAPT_LANE_ACC_W'(ACC_MIN) : ADAPT_LANE_ACC_W'(ACC_MAX);
  endfunction

  always_comb begin
    next_re = '0;
    next_im = '0;
    clip_re = 1'b0;
    clip_im = 1'b0;
    if (op3_r == LANE_UPDATE) begin
      next_re = step_part(re_r[phase3_r], delta_re_r, i_leak_shift, clip_re);
      next_im = step_part(im_r[phase3_r], delta_im_r, i_leak_shift, clip_im);
    end
  end

  assign lane_we  = i_rst_n & (op3_r != LANE_NONE);
  assign host_hit = i_host_we & (i_host_idx == phase3_r);

  // Tap registers, written by a restart, the host or the lane in that order of priority
  // Restart and host writes open the gate without i_en because they must never be lost.
  hd_clock_gate u_gate_store (
      .i_clk    (i_clk),
      .i_en     (i_init_we | i_host_we | (i_en & lane_we) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_store)
  );

  always_ff @(posedge clk_store) begin
    for (int k = 0; k < FOLD; k++) begin
      if (i_init_we) begin
        re_r[k] <= signed'({i_init_taps[k].re, EXTRA_W'(0)});
        im_r[k] <= signed'({i_init_taps[k].im, EXTRA_W'(0)});
      end else if (i_host_we && int'(i_host_idx) == k) begin
        re_r[k] <= signed'({i_host_data.re, EXTRA_W'(0)});
        im_r[k] <= signed'({i_host_data.im, EXTRA_W'(0)});
      end else if (lane_we && i_en && int'(phase3_r) == k) begin
        re_r[k] <= next_re;
        im_r[k] <= next_im;
      end
    end
  end

  // Present the filter view
  always_comb begin
    for (int k = 0; k < FOLD; k++) begin
      o_taps[k].re = re_r[k][ADAPT_LANE_ACC_W-1:EXTRA_W];
      o_taps[k].im = im_r[k][ADAPT_LANE_ACC_W-1:EXTRA_W];
    end
  end

  // Update clamp, only for a write that is not overridden
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= i_en & (op3_r == LANE_UPDATE) & (clip_re | clip_im) & ~i_init_we & ~host_hit;
    end
  end

  assign o_sat = sat_r;
  assign o_written = i_en & lane_we & ~i_init_we & ~host_hit;

endmodule
