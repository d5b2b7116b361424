// Error pipeline mutant properties

module hd_adapt_err_mut_props
  import hd_pkg::*;
#(
    parameter int T_W = 24,
    parameter int U_W = 22,
    parameter int WIDE_W = 42
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic clk_u,
    input logic r_vld_r,
    input logic t_vld_r,
    input logic u_vld_r,
    input logic r_upd_r,
    input logic t_upd_r,
    input logic u_upd_r,
    input logic [NPOL-1:0][1:0][ADAPT_ERR_W-1:0] e_r,
    input logic [NPOL-1:0][1:0][T_W-1:0] t_r,
    input logic [4:0] t_shift_r,
    input logic [NPOL-1:0][1:0][U_W-1:0] u_r,
    input logic [NPOL-1:0] u_clip_r,
    input logic [NPOL-1:0] eps_clip
);

  localparam logic signed [U_W-1:0] U_MAX = U_W'(2 ** (U_W - 1) - 1);
  localparam logic signed [U_W-1:0] U_MIN = U_W'(-(2 ** (U_W - 1)));

  // Check reachable states only, from the first cycle out of reset
  logic reset_seen = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic checked;

  assign checked = reset_seen && i_rst_n;

  // M39: valid without update happens only in HOLD, where the error and every later stage are zero.
  // The checks are immediate so that induction can assume them between clock edges too.
  always_comb begin
    if (checked) begin
      p_m39_update_valid :
      assert ((!r_upd_r || r_vld_r) && (!t_upd_r || t_vld_r) && (!u_upd_r || u_vld_r));
      p_m39_hold_r : assert (!r_vld_r || r_upd_r || e_r == '0);
      p_m39_hold_t : assert (!t_vld_r || t_upd_r || t_r == '0);
      p_m39_hold_u : assert (!u_vld_r || u_upd_r || (u_r == '0 && u_clip_r == '0));
      p_m39_equivalent :
      assert (((u_vld_r && u_upd_r) ? eps_clip : '0) == ((u_vld_r || u_upd_r) ? eps_clip : '0));
    end
  end

  // M42: the clip flag of the mutant, loaded with the stage from the same product
  function automatic logic clip_mutant(input logic [T_W-1:0] t, input logic [4:0] shift);
    logic signed [WIDE_W-1:0] wide;
    wide = (WIDE_W'($signed(t)) <<< (ADAPT_EPS_GAIN + 1)) >>> shift;
    return (wide > WIDE_W'(U_MAX)) || (wide <= WIDE_W'(U_MIN));
  endfunction

  logic [NPOL-1:0] clip_mutant_r;
  logic loaded = 1'b0;

  always_ff @(posedge clk_u) begin
    loaded <= 1'b1;
    for (int p = 0; p < NPOL; p++) begin
      clip_mutant_r[p] <= clip_mutant(t_r[p][0], t_shift_r) | clip_mutant(t_r[p][1], t_shift_r);
    end
  end

  // Compare the flags from the first load of the stage
  always_comb begin
    if (loaded) begin
      p_m42_wider : assert ((u_clip_r & ~clip_mutant_r) == '0);
      p_m42_flagged : assert ((clip_mutant_r & ~eps_clip) == '0);
    end
  end

endmodule

bind hd_adapt_err hd_adapt_err_mut_props #(
    .T_W   (T_W),
    .U_W   (U_W),
    .WIDE_W(WIDE_W)
) u_mut_props (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .clk_u    (clk_u),
    .r_vld_r  (r_vld_r),
    .t_vld_r  (t_vld_r),
    .u_vld_r  (u_vld_r),
    .r_upd_r  (r_upd_r),
    .t_upd_r  (t_upd_r),
    .u_upd_r  (u_upd_r),
    .e_r      (e_r),
    .t_r      (t_r),
    .t_shift_r(t_shift_r),
    .u_r      (u_r),
    .u_clip_r (u_clip_r),
    .eps_clip (eps_clip)
);
