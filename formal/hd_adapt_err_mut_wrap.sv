// Error pipeline mutant proofs

module hd_adapt_err_mut_wrap
  import hd_pkg::*;
(
    input logic clk,
    input logic any_en,
    input step_t [4:0] any_step,
    input order_t any_order,
    input eq_mode_e any_mode,
    input logic any_track,
    input logic any_slot_valid,
    input logic [1:0] any_slot_phase,
    input logic [ADAPT_SYM_IDX_W-1:0] any_slot_index,
    input logic any_y_valid,
    input cplx_t [NPOL-1:0] any_y,
    input logic [ADAPT_TAG_W-1:0] any_y_count,
    input logic any_err_valid,
    input cplx_t [NPOL-1:0] any_err,
    input logic [ADAPT_TAG_W-1:0] any_err_count,
    input logic [ADAPT_TAG_W-1:0] any_read_count
);

  // Register the free inputs like a synchronous driver
  logic rst_n = 1'b0;
  logic en_r;
  step_t [4:0] step_r;
  order_t order_r;
  eq_mode_e mode_r;
  logic track_r;
  logic slot_valid_r;
  logic [1:0] slot_phase_r;
  logic [ADAPT_SYM_IDX_W-1:0] slot_index_r;
  logic y_valid_r;
  cplx_t [NPOL-1:0] y_r;
  logic [ADAPT_TAG_W-1:0] y_count_r;
  logic err_valid_r;
  cplx_t [NPOL-1:0] err_r;
  logic [ADAPT_TAG_W-1:0] err_count_r;
  logic [ADAPT_TAG_W-1:0] read_count_r;

  always_ff @(posedge clk) begin
    rst_n        <= 1'b1;
    en_r         <= any_en;
    step_r       <= any_step;
    order_r      <= any_order;
    mode_r       <= any_mode;
    track_r      <= any_track;
    slot_valid_r <= any_slot_valid;
    slot_phase_r <= any_slot_phase;
    slot_index_r <= any_slot_index;
    y_valid_r    <= any_y_valid;
    y_r          <= any_y;
    y_count_r    <= any_y_count;
    err_valid_r  <= any_err_valid;
    err_r        <= any_err;
    err_count_r  <= any_err_count;
    read_count_r <= any_read_count;
  end

  logic read_valid;
  logic read_update;
  logic read_whiten;
  eps_t [NPOL-1:0] read_eps;
  logic [NPOL-1:0] sat;

  // Keep the scan enable low, because it opens every stage gate whatever the valid chain says
  hd_adapt_err u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (1'b0),
      .i_en          (en_r),
      .i_step_whiten (step_r[0]),
      .i_step_cma    (step_r[1]),
      .i_step_sag    (step_r[2]),
      .i_step_dd     (step_r[3]),
      .i_step_track  (step_r[4]),
      .i_order       (order_r),
      .i_mode        (mode_r),
      .i_track       (track_r),
      .i_slot_valid  (slot_valid_r),
      .i_slot_phase  (slot_phase_r),
      .i_slot_index  (slot_index_r),
      .i_y_valid     (y_valid_r),
      .i_y           (y_r),
      .i_y_count     (y_count_r),
      .i_err_valid   (err_valid_r),
      .i_err         (err_r),
      .i_err_count   (err_count_r),
      .i_read_count  (read_count_r),
      .o_read_valid  (read_valid),
      .o_read_update (read_update),
      .o_read_whiten (read_whiten),
      .o_read_eps    (read_eps),
      .o_sat         (sat)
  );

endmodule

// Mutant proofs inside the error pipeline, bound to every instance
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
      p_m39_hold_r :
      assert (!r_vld_r || r_upd_r || e_r == '0);
      p_m39_hold_t :
      assert (!t_vld_r || t_upd_r || t_r == '0);
      p_m39_hold_u :
      assert (!u_vld_r || u_upd_r || (u_r == '0 && u_clip_r == '0));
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
      p_m42_wider :
      assert ((u_clip_r & ~clip_mutant_r) == '0);
      p_m42_flagged :
      assert ((clip_mutant_r & ~eps_clip) == '0);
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
