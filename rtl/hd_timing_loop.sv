// Timing error detector and loop filter

module hd_timing_loop
  import hd_pkg::*;
#(
    parameter int U_W = 33
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_loop_en,
    input  logic                   i_freeze,
    input  step_t                  i_kp,
    input  step_t                  i_ki,
    input  logic                   i_strobe,
    input  logic                   i_last,
    input  cplx_t       [NPOL-1:0] i_data,
    output logic signed [ U_W-1:0] o_u,
    output logic        [    31:0] o_integ,
    output logic                   o_sat_loop
);

  localparam int DIFF_W = SMP_W + 1;
  localparam int PP_W = 26;
  localparam int PROD_W = 34;
  localparam int POL_W = 35;
  localparam int E_W = 36;
  localparam int GAIN_W = E_W + 5;
  localparam int STEP_W = GAIN_W + 8;
  localparam int INTEG_W = 32;
  localparam int INTEG_FRAC = 8;
  localparam int HALF_W = SMP_W / 2;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = {1'b1, {(INTEG_W - 1) {1'b0}}};
  // Clamp the step to plus or minus 2^32 so that the integrator sum still shows every overflow
  localparam logic signed [INTEG_W+1:0] STEP_MAX = {2'b01, {INTEG_W{1'b0}}};
  localparam logic signed [INTEG_W+1:0] STEP_MIN = {2'b11, {INTEG_W{1'b0}}};

  // Pair registers
  cplx_t [NPOL-1:0] mid_r;
  cplx_t [NPOL-1:0] prev_r;
  logic primed_r;

  // Detector pipeline
  logic [5:1] ted_vld_r;
  logic signed [NPOL-1:0][1:0][DIFF_W-1:0] diff_r;
  cplx_t [NPOL-1:0] mid_d_r;
  logic signed [NPOL-1:0][1:0][PP_W-1:0] pp_hi_r;
  logic signed [NPOL-1:0][1:0][PP_W-1:0] pp_lo_r;
  logic signed [NPOL-1:0][1:0][PROD_W-1:0] prod_r;
  logic signed [NPOL-1:0][POL_W-1:0] pol_sum_r;
  logic signed [E_W-1:0] err_r;

  // Loop filter pipeline
  logic [3:1] filt_vld_r;
  logic signed [GAIN_W-1:0] prop_mul_r;
  logic signed [GAIN_W-1:0] integ_mul_r;
  logic [4:0] kp_shift_r;
  logic [4:0] ki_shift_r;
  logic freeze_r;
  logic freeze_d_r;
  logic signed [INTEG_W-1:0] prop_r;
  logic signed [INTEG_W-1:0] prop_d_r;
  logic signed [INTEG_W+1:0] step_r;
  logic prop_sat_r;
  logic signed [INTEG_W-1:0] integ_r;
  logic signed [U_W-1:0] u_r;
  logic sat_loop_r;

  logic on_time;
  logic signed [GAIN_W-1:0] prop_shift;
  logic signed [STEP_W-1:0] step_wide;
  logic signed [STEP_W-1:0] step_shift;
  logic signed [INTEG_W+1:0] integ_sum;

  assign on_time = i_strobe & i_last;

  // Keep the mid-symbol and the previous on-time sample
  always_ff @(posedge i_clk) begin
    if (i_strobe & ~i_last) begin
      mid_r <= i_data;
    end
    if (on_time) begin
      prev_r <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
    end else if (on_time) begin
      primed_r <= 1'b1;
    end
  end

  // Valid bits of the detector and the filter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ted_vld_r  <= '0;
      filt_vld_r <= '0;
    end else begin
      ted_vld_r  <= {ted_vld_r[4:1], on_time & primed_r};
      filt_vld_r <= {filt_vld_r[2:1], ted_vld_r[5]};
    end
  end

  // Differences x(k-1) - x(k)
  always_ff @(posedge i_clk) begin
    if (on_time & primed_r) begin
      for (int p = 0; p < NPOL; p++) begin
        diff_r[p][0] <= DIFF_W'(prev_r[p].re) - DIFF_W'(i_data[p].re);
        diff_r[p][1] <= DIFF_W'(prev_r[p].im) - DIFF_W'(i_data[p].im);
      end
      mid_d_r <= mid_r;
    end
  end

  // Partial products with the mid-symbol sample
  always_ff @(posedge i_clk) begin
    if (ted_vld_r[1]) begin
      for (int p = 0; p < NPOL; p++) begin
        pp_hi_r[p][0] <= PP_W'($signed(diff_r[p][0]) * $signed(mid_d_r[p].re[SMP_W-1:HALF_W]));
        pp_lo_r[p][0] <= PP_W'($signed(diff_r[p][0]) * $signed({1'b0, mid_d_r[p].re[HALF_W-1:0]}));
        pp_hi_r[p][1] <= PP_W'($signed(diff_r[p][1]) * $signed(mid_d_r[p].im[SMP_W-1:HALF_W]));
        pp_lo_r[p][1] <= PP_W'($signed(diff_r[p][1]) * $signed({1'b0, mid_d_r[p].im[HALF_W-1:0]}));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ted_vld_r[2]) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int c = 0; c < 2; c++) begin
          prod_r[p][c] <= (PROD_W'($signed(pp_hi_r[p][c])) <<< HALF_W) +
              PROD_W'($signed(pp_lo_r[p][c]));
        end
      end
    end
  end

  // Sum real and imaginary parts, then polarizations
  always_ff @(posedge i_clk) begin
    if (ted_vld_r[3]) begin
      for (int p = 0; p < NPOL; p++) begin
        pol_sum_r[p] <= POL_W'($signed(prod_r[p][0])) + POL_W'($signed(prod_r[p][1]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ted_vld_r[4]) begin
      if (NPOL == 2) begin
        err_r <= E_W'($signed(pol_sum_r[0])) + E_W'($signed(pol_sum_r[NPOL-1]));
      end else begin
        err_r <= E_W'($signed(pol_sum_r[0]));
      end
    end
  end

  // Apply the gain mantissas and take the rest of the gains along
  always_ff @(posedge i_clk) begin
    if (ted_vld_r[5]) begin
      prop_mul_r  <= GAIN_W'(err_r * $signed({1'b0, i_kp.mant}));
      integ_mul_r <= GAIN_W'(err_r * $signed({1'b0, i_ki.mant}));
      kp_shift_r  <= i_kp.shift;
      ki_shift_r  <= i_ki.shift;
      freeze_r    <= i_freeze;
    end
  end

  // Apply the gain shifts and saturate
  assign prop_shift = prop_mul_r >>> kp_shift_r;
  assign step_wide  = STEP_W'(integ_mul_r) <<< INTEG_FRAC;
  assign step_shift = step_wide >>> ki_shift_r;

  always_ff @(posedge i_clk) begin
    if (filt_vld_r[1]) begin
      freeze_d_r <= freeze_r;
      if (prop_shift > GAIN_W'(INTEG_MAX)) begin
        prop_r     <= INTEG_MAX;
        prop_sat_r <= 1'b1;
      end else if (prop_shift < GAIN_W'(INTEG_MIN)) begin
        prop_r     <= INTEG_MIN;
        prop_sat_r <= 1'b1;
      end else begin
        prop_r     <= INTEG_W'(prop_shift);
        prop_sat_r <= 1'b0;
      end
      if (step_shift > STEP_W'(STEP_MAX)) begin
        step_r <= STEP_MAX;
      end else if (step_shift < STEP_W'(STEP_MIN)) begin
        step_r <= STEP_MIN;
      end else begin
        step_r <= (INTEG_W + 2)'(step_shift);
      end
    end
  end

  // Integrator
  assign integ_sum = (INTEG_W + 2)'(integ_r) + step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_loop_en) begin
      integ_r    <= '0;
      sat_loop_r <= 1'b0;
    end else if (filt_vld_r[2]) begin
      sat_loop_r <= prop_sat_r;
      if (!freeze_d_r) begin
        if (integ_sum > (INTEG_W + 2)'(INTEG_MAX)) begin
          integ_r    <= INTEG_MAX;
          sat_loop_r <= 1'b1;
        end else if (integ_sum < (INTEG_W + 2)'(INTEG_MIN)) begin
          integ_r    <= INTEG_MIN;
          sat_loop_r <= 1'b1;
        end else begin
          integ_r <= INTEG_W'(integ_sum);
        end
      end
    end else begin
      sat_loop_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (filt_vld_r[2]) begin
      prop_d_r <= prop_r;
    end
  end

  // Loop output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_loop_en) begin
      u_r <= '0;
    end else if (filt_vld_r[3]) begin
      u_r <= U_W'(prop_d_r) + U_W'(integ_r >>> INTEG_FRAC);
    end
  end

  assign o_u        = u_r;
  assign o_integ    = integ_r;
  assign o_sat_loop = sat_loop_r;

  // Assertions
`ifndef SYNTHESIS
  a_pair_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      on_time |=> !on_time ##1 !on_time ##1 !on_time)
  else $error("hd_timing_loop: on-time samples less than four cycles apart");

  a_update_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ted_vld_r[1] |-> !(|ted_vld_r[4:2]))
  else $error("hd_timing_loop: detector updates overlap");
`endif

endmodule
