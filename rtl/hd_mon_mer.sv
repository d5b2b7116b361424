// MER of one polarization

module hd_mon_mer
  import hd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_test_en,
    input  logic                         i_en,
    input  logic                         i_valid,
    input  logic                         i_close,
    input  logic        [ MER_WIN_W-1:0] i_win,
    input  cplx_t                        i_dec,
    input  cplx_t                        i_err,
    output logic signed [     MER_W-1:0] o_mer,
    output logic        [MER_MEAN_W-1:0] o_err,
    output logic        [MER_MEAN_W-1:0] o_sig,
    output logic                         o_sat
);

  localparam int NCOMP = 4;
  localparam int MAG_W = SMP_W;
  localparam int HALF_W = MAG_W / 2;
  localparam int PART_W = MAG_W + HALF_W;
  localparam int SQ_W = 2 * MAG_W;
  localparam int POW_W = SQ_W;
  localparam int DIFF_W = MER_LOG_W + 1;
  localparam int HI_K = MER_DB_K >> MER_LOG_FRAC;
  localparam int LO_K = MER_DB_K - (HI_K << MER_LOG_FRAC);
  localparam int HI_W = DIFF_W + 2;
  localparam int LO_W = DIFF_W + 6;
  localparam int SUM_W = DIFF_W + MER_LOG_FRAC + 3;
  localparam logic [MER_ACC_W-1:0] ACC_MAX = '1;
  localparam logic [MER_MEAN_W-1:0] MEAN_MAX = '1;

  // Component order: error re, error im, decision re, decision im
  localparam int ERR_RE = 0;
  localparam int ERR_IM = 1;
  localparam int DEC_RE = 2;
  localparam int DEC_IM = 3;

  logic clk_mag;
  logic clk_part;
  logic clk_square;
  logic clk_power;
  logic clk_acc;
  logic clk_mean;
  logic clk_log;
  logic clk_diff;
  logic clk_prod;
  logic clk_out;

  logic mag_vld_r;
  logic part_vld_r;
  logic square_vld_r;
  logic power_vld_r;
  logic total_vld_r;
  logic mean_vld_r;
  logic log_vld_r;
  logic diff_vld_r;
  logic prod_vld_r;
  logic sat_r;

  logic [NCOMP-1:0][MAG_W-1:0] mag_r;
  logic mag_close_r;
  logic [MER_WIN_W-1:0] mag_win_r;
  logic [NCOMP-1:0][PART_W-1:0] part_lo_r;
  logic [NCOMP-1:0][PART_W-1:0] part_hi_r;
  logic part_close_r;
  logic [MER_WIN_W-1:0] part_win_r;
  logic [NCOMP-1:0][SQ_W-1:0] square_r;
  logic square_close_r;
  logic [MER_WIN_W-1:0] square_win_r;
  logic [POW_W-1:0] power_err_r;
  logic [POW_W-1:0] power_sig_r;
  logic power_close_r;
  logic [MER_WIN_W-1:0] power_win_r;

  logic [MER_ACC_W:0] sum_err;
  logic [MER_ACC_W:0] sum_sig;
  logic [MER_ACC_W-1:0] clamp_err;
  logic [MER_ACC_W-1:0] clamp_sig;
  logic [MER_ACC_W-1:0] acc_err_r;
  logic [MER_ACC_W-1:0] acc_sig_r;
  logic [MER_ACC_W-1:0] total_err_r;
  logic [MER_ACC_W-1:0] total_sig_r;
  logic [MER_WIN_W-1:0] total_win_r;

  logic [MER_ACC_W-1:0] shift_err;
  logic [MER_ACC_W-1:0] shift_sig;
  logic over_err;
  logic over_sig;
  logic [MER_MEAN_W-1:0] mean_err_r;
  logic [MER_MEAN_W-1:0] mean_sig_r;

  logic [1:0][MER_MEAN_W-1:0] log_in;
  logic [1:0][4:0] lead;
  logic [1:0][MER_MEAN_W-1:0] norm;
  logic [1:0][MER_LOG_FRAC-1:0] log_frac;
  logic [1:0][MER_LOG_W-1:0] log_r;
  logic [1:0] log_zero_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic [1:0] diff_zero_r;
  logic signed [HI_W-1:0] prod_hi_r;
  logic signed [LO_W-1:0] prod_lo_r;
  logic [1:0] prod_zero_r;
  logic signed [SUM_W-1:0] db_sum;

  logic signed [MER_W-1:0] mer_r;
  logic [MER_MEAN_W-1:0] err_r;
  logic [MER_MEAN_W-1:0] sig_r;

  // Stage valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_vld_r    <= 1'b0;
      part_vld_r   <= 1'b0;
      square_vld_r <= 1'b0;
      power_vld_r  <= 1'b0;
      total_vld_r  <= 1'b0;
      mean_vld_r   <= 1'b0;
      log_vld_r    <= 1'b0;
      diff_vld_r   <= 1'b0;
      prod_vld_r   <= 1'b0;
      sat_r        <= 1'b0;
    end else begin
      mag_vld_r <= i_valid;
      part_vld_r <= mag_vld_r;
      square_vld_r <= part_vld_r;
      power_vld_r <= square_vld_r;
      total_vld_r <= power_vld_r & power_close_r;
      mean_vld_r <= total_vld_r;
      log_vld_r <= mean_vld_r;
      diff_vld_r <= log_vld_r;
      prod_vld_r <= diff_vld_r;
      // A clamped mean pulses one cycle after the accumulation, and only when the closing
      // symbol's accumulation did not pulse, so that a symbol is counted once.
      sat_r <= (power_vld_r & ((clamp_err != sum_err[MER_ACC_W-1:0]) |
                               (clamp_sig != sum_sig[MER_ACC_W-1:0]))) |
               (total_vld_r & (over_err | over_sig) & ~sat_r);
    end
  end

  // Stage clock gates
  hd_clock_gate u_gate_mag (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mag)
  );

  hd_clock_gate u_gate_part (
      .i_clk    (i_clk),
      .i_en     ((i_en & mag_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_part)
  );

  hd_clock_gate u_gate_square (
      .i_clk    (i_clk),
      .i_en     ((i_en & part_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_square)
  );

  hd_clock_gate u_gate_power (
      .i_clk    (i_clk),
      .i_en     ((i_en & square_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_power)
  );

  hd_clock_gate u_gate_acc (
      .i_clk    (i_clk),
      .i_en     ((i_en & power_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_acc)
  );

  hd_clock_gate u_gate_mean (
      .i_clk    (i_clk),
      .i_en     ((i_en & total_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mean)
  );

  hd_clock_gate u_gate_log (
      .i_clk    (i_clk),
      .i_en     ((i_en & mean_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_log)
  );

  hd_clock_gate u_gate_diff (
      .i_clk    (i_clk),
      .i_en     ((i_en & log_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_diff)
  );

  hd_clock_gate u_gate_prod (
      .i_clk    (i_clk),
      .i_en     ((i_en & diff_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_prod)
  );

  hd_clock_gate u_gate_out (
      .i_clk    (i_clk),
      .i_en     ((i_en & prod_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_out)
  );

  // Take magnitudes
  // The magnitude of -32768 is 32768, which still fits the unsigned 16 bits.
  always_ff @(posedge clk_mag) begin
    mag_r[ERR_RE] <= i_err.re[SMP_W-1] ? MAG_W'(-i_err.re) : MAG_W'(i_err.re);
    mag_r[ERR_IM] <= i_err.im[SMP_W-1] ? MAG_W'(-i_err.im) : MAG_W'(i_err.im);
    mag_r[DEC_RE] <= i_dec.re[SMP_W-1] ? MAG_W'(-i_dec.re) : MAG_W'(i_dec.re);
    mag_r[DEC_IM] <= i_dec.im[SMP_W-1] ? MAG_W'(-i_dec.im) : MAG_W'(i_dec.im);
    mag_close_r   <= i_close;
    mag_win_r     <= i_win;
  end

  // Square in two halves
  always_ff @(posedge clk_part) begin
    for (int c = 0; c < NCOMP; c++) begin
      part_lo_r[c] <= PART_W'(mag_r[c]) * PART_W'(mag_r[c][HALF_W-1:0]);
      part_hi_r[c] <= PART_W'(mag_r[c]) * PART_W'(mag_r[c][MAG_W-1:HALF_W]);
    end
    part_close_r <= mag_close_r;
    part_win_r   <= mag_win_r;
  end

  always_ff @(posedge clk_square) begin
    for (int c = 0; c < NCOMP; c++) begin
      square_r[c] <= SQ_W'(part_lo_r[c]) + (SQ_W'(part_hi_r[c]) << HALF_W);
    end
    square_close_r <= part_close_r;
    square_win_r   <= part_win_r;
  end

  // Sum the component powers
  always_ff @(posedge clk_power) begin
    power_err_r   <= square_r[ERR_RE] + square_r[ERR_IM];
    power_sig_r   <= square_r[DEC_RE] + square_r[DEC_IM];
    power_close_r <= square_close_r;
    power_win_r   <= square_win_r;
  end

  // Accumulate with saturation
  assign sum_err   = {1'b0, acc_err_r} + (MER_ACC_W + 1)'(power_err_r);
  assign sum_sig   = {1'b0, acc_sig_r} + (MER_ACC_W + 1)'(power_sig_r);
  assign clamp_err = sum_err[MER_ACC_W] ? ACC_MAX : sum_err[MER_ACC_W-1:0];
  assign clamp_sig = sum_sig[MER_ACC_W] ? ACC_MAX : sum_sig[MER_ACC_W-1:0];

  always_ff @(posedge clk_acc) begin
    if (!i_rst_n) begin
      acc_err_r <= '0;
      acc_sig_r <= '0;
    end else if (power_close_r) begin
      acc_err_r   <= '0;
      acc_sig_r   <= '0;
      total_err_r <= clamp_err;
      total_sig_r <= clamp_sig;
      total_win_r <= power_win_r;
    end else begin
      acc_err_r <= clamp_err;
      acc_sig_r <= clamp_sig;
    end
  end

  // Divide by the window length
  assign shift_err = total_err_r >> total_win_r;
  assign shift_sig = total_sig_r >> total_win_r;

  // Clamp the means to 32 bits
  // Only the first window after a shorter W is committed can hold enough symbols to reach the clamp.
  assign over_err  = |shift_err[MER_ACC_W-1:MER_MEAN_W];
  assign over_sig  = |shift_sig[MER_ACC_W-1:MER_MEAN_W];

  always_ff @(posedge clk_mean) begin
    mean_err_r <= over_err ? MEAN_MAX : shift_err[MER_MEAN_W-1:0];
    mean_sig_r <= over_sig ? MEAN_MAX : shift_sig[MER_MEAN_W-1:0];
  end

  // Take log2 through the leading one and the table
  assign log_in[0] = mean_err_r;
  assign log_in[1] = mean_sig_r;

  for (genvar i = 0; i < 2; i++) begin : g_log
    always_comb begin
      lead[i] = '0;
      for (int b = 0; b < MER_MEAN_W; b++) begin
        if (log_in[i][b]) begin
          lead[i] = 5'(b);
        end
      end
    end

    assign norm[i] = log_in[i] << (5'(MER_MEAN_W - 1) - lead[i]);

    hd_mon_log_rom u_rom (
        .i_addr(norm[i][MER_MEAN_W-2-:MER_LOG_IDX_W]),
        .o_data(log_frac[i])
    );
  end

  always_ff @(posedge clk_log) begin
    for (int i = 0; i < 2; i++) begin
      log_r[i]      <= {lead[i], log_frac[i]};
      log_zero_r[i] <= (log_in[i] == '0);
    end
  end

  // Difference of the logs
  always_ff @(posedge clk_diff) begin
    diff_r      <= $signed({1'b0, log_r[1]}) - $signed({1'b0, log_r[0]});
    diff_zero_r <= log_zero_r;
  end

  // Scale to 1/256 dB, constant split as 3 * 4096 + 42
  always_ff @(posedge clk_prod) begin
    prod_hi_r   <= HI_W'(diff_r) * HI_W'(HI_K);
    prod_lo_r   <= LO_W'(diff_r) * LO_W'(LO_K);
    prod_zero_r <= diff_zero_r;
  end

  assign db_sum = (SUM_W'(prod_hi_r) <<< MER_LOG_FRAC) + SUM_W'(prod_lo_r) +
                  SUM_W'(1 << (MER_DB_SHIFT - 1));

  // Publish the window results together
  always_ff @(posedge clk_out) begin
    if (!i_rst_n) begin
      mer_r <= '0;
      err_r <= '0;
      sig_r <= '0;
    end else begin
      err_r <= mean_err_r;
      sig_r <= mean_sig_r;
      if (prod_zero_r[0]) begin
        mer_r <= MER_W'(16'sh7fff);
      end else if (prod_zero_r[1]) begin
        mer_r <= MER_W'(16'sh8000);
      end else begin
        mer_r <= MER_W'(db_sum >>> MER_DB_SHIFT);
      end
    end
  end

  assign o_mer = mer_r;
  assign o_err = err_r;
  assign o_sig = sig_r;
  assign o_sat = sat_r;

  a_close_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mean_vld_r |-> !total_vld_r);

`ifndef SYNTHESIS
  // Expected means, by comparison with the limit
  logic [MER_MEAN_W-1:0] limit_err;
  logic [MER_MEAN_W-1:0] limit_sig;

  assign limit_err = (shift_err > MER_ACC_W'(MEAN_MAX)) ? MEAN_MAX : MER_MEAN_W'(shift_err);
  assign limit_sig = (shift_sig > MER_ACC_W'(MEAN_MAX)) ? MEAN_MAX : MER_MEAN_W'(shift_sig);

  a_mean_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      total_vld_r && i_en |=> mean_err_r == $past(
      limit_err
  ) && mean_sig_r == $past(
      limit_sig
  ));

  a_sat_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat |=> !o_sat);
`endif

endmodule
