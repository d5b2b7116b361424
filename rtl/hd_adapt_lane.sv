// Tap bank with update lane

module hd_adapt_lane
  import hd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_test_en,
    input  logic                    i_en,
    input  lane_op_e                i_op,
    input  cplx_t                   i_x,
    input  eps_t                    i_eps,
    input  logic     [         1:0] i_write_phase,
    input  logic     [         3:0] i_leak_shift,
    input  logic                    i_init_we,
    input  ctap_t    [    FOLD-1:0] i_init_taps,
    input  logic                    i_host_we,
    input  logic     [         1:0] i_host_idx,
    input  ctap_t                   i_host_data,
    input  logic                    i_energy_run,
    input  logic     [         1:0] i_energy_phase,
    input  logic                    i_energy_sum,
    input  logic                    i_energy_add,
    input  logic                    i_energy_first,
    input  logic                    i_energy_last,
    output ctap_t    [    FOLD-1:0] o_taps,
    output logic                    o_written,
    output logic                    o_sat,
    output logic     [ENERGY_W-1:0] o_energy
);

  localparam int EXTRA_W = TAP_ACC_W - TAP_W;
  localparam int PART_W = ADAPT_EPS_W + 9;
  localparam int DELTA_W = ADAPT_EPS_W + SMP_W + 2 - ADAPT_PROD_SHIFT;
  localparam int SUM_W = ADAPT_EPS_W + SMP_W + 2;
  localparam int NEXT_W = TAP_ACC_W + 2;
  localparam int SQ_W = 2 * TAP_W;
  localparam int SQ_PART_W = TAP_W + 2;
  localparam int ENERGY_SUM_W = SQ_W + 3;
  localparam logic signed [NEXT_W-1:0] ACC_MAX = NEXT_W'(2 ** (TAP_ACC_W - 1) - 1);
  localparam logic signed [NEXT_W-1:0] ACC_MIN = NEXT_W'(-(2 ** (TAP_ACC_W - 1)));

  typedef logic signed [TAP_ACC_W-1:0] acc_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // Product of eps and one part of x, from 8-bit halves of x
  typedef struct packed {
    part_t hi;
    part_t lo;
  } split_t;

  // Square of one 18-bit part from 9-bit halves
  typedef struct packed {
    logic signed [SQ_PART_W-1:0] hh;
    logic signed [SQ_PART_W-1:0] hl;
    logic signed [SQ_PART_W-1:0] ll;
  } sq_part_t;

  logic clk_ctl;
  logic clk_part;
  logic clk_delta;
  logic clk_store;
  logic clk_energy;
  logic clk_sum;
  logic clk_add;

  lane_op_e op2_r;
  lane_op_e op3_r;

  split_t rr_r;
  split_t ii_r;
  split_t ir_r;
  split_t ri_r;
  delta_t delta_re_r;
  delta_t delta_im_r;

  acc_t [FOLD-1:0] re_r;
  acc_t [FOLD-1:0] im_r;
  acc_t next_re;
  acc_t next_im;
  logic clip_re;
  logic clip_im;
  logic lane_we;
  logic sat_r;

  sq_part_t [1:0] sq_part_r;
  logic [SQ_W:0] sq_r;
  logic [ENERGY_SUM_W-1:0] energy_acc_r;
  logic [ENERGY_SUM_W-1:0] energy_total;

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
      op2_r <= LANE_NONE;
      op3_r <= LANE_NONE;
    end else begin
      op2_r <= i_op;
      op3_r <= op2_r;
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

  // Form partial products of eps and x
  function automatic split_t multiply_part(logic signed [ADAPT_EPS_W-1:0] eps, smp_t x);
    split_t part;
    part.hi = PART_W'(eps) * PART_W'($signed(x[SMP_W-1:8]));
    part.lo = PART_W'(eps) * PART_W'($signed({1'b0, x[7:0]}));
    return part;
  endfunction

  always_ff @(posedge clk_part) begin
    rr_r <= multiply_part(i_eps.re, i_x.re);
    ii_r <= multiply_part(i_eps.im, i_x.im);
    ir_r <= multiply_part(i_eps.im, i_x.re);
    ri_r <= multiply_part(i_eps.re, i_x.im);
  end

  // Combine into eps * conj(x) and round off the product shift
  function automatic logic signed [SUM_W-1:0] whole(split_t part);
    return (SUM_W'(part.hi) <<< 8) + SUM_W'(part.lo);
  endfunction

  always_ff @(posedge clk_delta) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    sum_re = whole(rr_r) + whole(ii_r) + SUM_W'(2 ** (ADAPT_PROD_SHIFT - 1));
    sum_im = whole(ir_r) - whole(ri_r) + SUM_W'(2 ** (ADAPT_PROD_SHIFT - 1));
    delta_re_r <= DELTA_W'(sum_re >>> ADAPT_PROD_SHIFT);
    delta_im_r <= DELTA_W'(sum_im >>> ADAPT_PROD_SHIFT);
  end

  // Leak, subtract and saturate one part
  function automatic acc_t step_part(acc_t value, delta_t delta, logic [3:0] leak_shift,
                                     output logic clip);
    logic signed [NEXT_W-1:0] leak;
    logic signed [NEXT_W-1:0] next;
    leak = (leak_shift == '0) ? '0 : NEXT_W'(value >>> leak_shift);
    next = NEXT_W'(value) - leak - NEXT_W'(delta);
    clip = (next > ACC_MAX) || (next < ACC_MIN);
    if (next > ACC_MAX) begin
      return TAP_ACC_W'(ACC_MAX);
    end else if (next < ACC_MIN) begin
      return TAP_ACC_W'(ACC_MIN);
    end
    return TAP_ACC_W'(next);
  endfunction

  always_comb begin
    next_re = '0;
    next_im = '0;
    clip_re = 1'b0;
    clip_im = 1'b0;
    if (op3_r == LANE_UPDATE) begin
      next_re = step_part(re_r[i_write_phase], delta_re_r, i_leak_shift, clip_re);
      next_im = step_part(im_r[i_write_phase], delta_im_r, i_leak_shift, clip_im);
    end
  end

  assign lane_we = i_rst_n & (op3_r != LANE_NONE);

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
      end else if (lane_we && i_en && int'(i_write_phase) == k) begin
        re_r[k] <= next_re;
        im_r[k] <= next_im;
      end
    end
  end

  // Present the filter view
  always_comb begin
    for (int k = 0; k < FOLD; k++) begin
      o_taps[k].re = re_r[k][TAP_ACC_W-1:EXTRA_W];
      o_taps[k].im = im_r[k][TAP_ACC_W-1:EXTRA_W];
    end
  end

  // Update clamp, only for a write that is not overridden
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= i_en & (op3_r == LANE_UPDATE) & (clip_re | clip_im) & ~i_init_we &
          ~(i_host_we & (i_host_idx == i_write_phase));
    end
  end

  assign o_sat = sat_r;
  assign o_written = i_en & lane_we & ~i_init_we & ~(i_host_we & (i_host_idx == i_write_phase));

  // Energy stage clock gates
  hd_clock_gate u_gate_energy (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_energy_run) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_energy)
  );

  hd_clock_gate u_gate_sum (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_energy_sum) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_sum)
  );

  hd_clock_gate u_gate_add (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_energy_add) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_add)
  );

  // Square the tap the filter reads in this phase
  function automatic sq_part_t square_part(tap_t value);
    sq_part_t part;
    logic signed [9:0] hi;
    logic signed [9:0] lo;
    hi = 10'($signed(value[TAP_W-1:9]));
    lo = $signed({1'b0, value[8:0]});
    part.hh = SQ_PART_W'(hi) * SQ_PART_W'(hi);
    part.hl = SQ_PART_W'(hi) * SQ_PART_W'(lo);
    part.ll = SQ_PART_W'(lo) * SQ_PART_W'(lo);
    return part;
  endfunction

  always_ff @(posedge clk_energy) begin
    sq_part_r[0] <= square_part(o_taps[i_energy_phase].re);
    sq_part_r[1] <= square_part(o_taps[i_energy_phase].im);
  end

  // Sum the partial squares of both parts
  function automatic logic [SQ_W:0] square_sum(sq_part_t part);
    logic signed [SQ_W:0] sum;
    sum = ((SQ_W + 1)'(part.hh) <<< 18) + ((SQ_W + 1)'(part.hl) <<< 10) + (SQ_W + 1)'(part.ll);
    return unsigned'(sum);
  endfunction

  always_ff @(posedge clk_sum) begin
    sq_r <= square_sum(sq_part_r[0]) + square_sum(sq_part_r[1]);
  end

  // Accumulate the four phases and publish the bank energy
  assign energy_total = (i_energy_first ? '0 : energy_acc_r) + ENERGY_SUM_W'(sq_r);

  always_ff @(posedge clk_add) begin
    energy_acc_r <= energy_total;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_energy <= '0;
    end else if (i_en && i_energy_add && i_energy_last) begin
      o_energy <= ENERGY_W'(energy_total >> ENERGY_SHIFT);
    end
  end

endmodule
