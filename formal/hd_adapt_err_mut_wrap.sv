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
    input logic [ADAPT_CTRL_IDX_W-1:0] any_slot_index,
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
  logic [ADAPT_CTRL_IDX_W-1:0] slot_index_r;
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
  lane_eps_t [NPOL-1:0] read_eps;
  logic [NPOL-1:0] sat;

  // Keep the scan enable low, because it opens every stage gate whatever the valid chain says
  hd_adapt_err u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (1'b0),
      .i_en         (en_r),
      .i_step_whiten(step_r[0]),
      .i_step_cma   (step_r[1]),
      .i_step_sag   (step_r[2]),
      .i_step_dd    (step_r[3]),
      .i_step_track (step_r[4]),
      .i_order      (order_r),
      .i_mode       (mode_r),
      .i_track      (track_r),
      .i_slot_valid (slot_valid_r),
      .i_slot_phase (slot_phase_r),
      .i_slot_index (slot_index_r),
      .i_y_valid    (y_valid_r),
      .i_y          (y_r),
      .i_y_count    (y_count_r),
      .i_err_valid  (err_valid_r),
      .i_err        (err_r),
      .i_err_count  (err_count_r),
      .i_read_count (read_count_r),
      .o_read_valid (read_valid),
      .o_read_update(read_update),
      .o_read_whiten(read_whiten),
      .o_read_eps   (read_eps),
      .o_sat        (sat)
  );

endmodule
