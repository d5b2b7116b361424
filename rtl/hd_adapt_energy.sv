// H-row energy comparison

module hd_adapt_energy
  import hd_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_test_en,
    input  logic              i_en,
    input  logic              i_run,
    input  logic  [      1:0] i_phase,
    input  ctap_t [NTAPS-1:0] i_direct,
    input  ctap_t [NTAPS-1:0] i_cross,
    output logic              o_cross_larger
);

  localparam int N_ROW_PATH = 2;
  localparam int SPLIT = 9;
  localparam int HI_SQ_W = 2 * (TAP_W - SPLIT) - 1;
  localparam int LO_SQ_W = 2 * SPLIT;
  localparam int SQ_W = HI_SQ_W + LO_SQ_W;
  localparam int MIXED_W = TAP_W;
  localparam int SUM_W = 44;
  localparam int N_TERM = NBANK * 2 * 2;
  localparam int DIRECT = 0;
  localparam int CROSS = 1;

  // Square of a component as two rows, hi^2 * 2^18 + lo^2 and hi * lo * 2^10
  typedef struct packed {
    logic [SQ_W-1:0] squares;
    logic signed [MIXED_W-1:0] mixed;
  } part_t;

  logic clk_part;
  logic clk_sum;
  logic clk_acc;

  logic part_vld_r;
  logic part_first_r;
  logic part_last_r;
  logic sum_vld_r;
  logic sum_first_r;
  logic sum_last_r;
  logic [1:0] seen_r;
  logic done_r;
  logic cross_larger_r;

  part_t [N_ROW_PATH-1:0][NBANK-1:0][1:0] part_r;
  logic [N_ROW_PATH-1:0][SUM_W-1:0] sum_r;
  logic [N_ROW_PATH-1:0][SUM_W-1:0] carry_r;
  logic [N_ROW_PATH-1:0][SUM_W-1:0] acc_sum_r;
  logic [N_ROW_PATH-1:0][SUM_W-1:0] acc_carry_r;

  // Stage control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_vld_r   <= 1'b0;
      part_first_r <= 1'b0;
      part_last_r  <= 1'b0;
      sum_vld_r    <= 1'b0;
      sum_first_r  <= 1'b0;
      sum_last_r   <= 1'b0;
      seen_r       <= '0;
      done_r       <= 1'b0;
    end else begin
      part_vld_r   <= i_run;
      part_first_r <= i_run & (i_phase == 2'd0);
      part_last_r  <= i_run & (i_phase == 2'd3);
      sum_vld_r    <= part_vld_r;
      sum_first_r  <= part_first_r;
      sum_last_r   <= part_last_r;
      done_r       <= sum_vld_r & sum_last_r & (seen_r == 2'd3);
      if (!sum_vld_r || sum_last_r) begin
        seen_r <= 2'd0;
      end else if (sum_first_r) begin
        seen_r <= 2'd1;
      end else if (seen_r != 2'd0) begin
        seen_r <= seen_r + 2'd1;
      end
    end
  end

  // Stage clock gates
  hd_clock_gate u_gate_part (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_run) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_part)
  );

  hd_clock_gate u_gate_sum (
      .i_clk    (i_clk),
      .i_en     ((i_en & part_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_sum)
  );

  hd_clock_gate u_gate_acc (
      .i_clk    (i_clk),
      .i_en     ((i_en & sum_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_acc)
  );

  // Split square of one component
  function automatic part_t square_part(tap_t value);
    part_t part;
    logic signed [TAP_W-1:0] hi;
    logic signed [TAP_W-1:0] lo;
    logic signed [TAP_W-1:0] hi_square;
    logic signed [TAP_W-1:0] lo_square;
    hi = TAP_W'($signed(value[TAP_W-1:SPLIT]));
    lo = TAP_W'($signed({1'b0, value[SPLIT-1:0]}));
    hi_square = hi * hi;
    lo_square = lo * lo;
    part.squares = (SQ_W'(unsigned'(hi_square)) << LO_SQ_W) | SQ_W'(unsigned'(lo_square));
    part.mixed = hi * lo;
    return part;
  endfunction

  // Square the taps the filter reads in this phase, zero operands while idle
  always_ff @(posedge clk_part) begin
    for (int bank = 0; bank < NBANK; bank++) begin
      ctap_t direct_tap;
      ctap_t cross_tap;
      direct_tap = i_run ? i_direct[FOLD*bank+int'(i_phase)] : '0;
      cross_tap  = i_run ? i_cross[FOLD*bank+int'(i_phase)] : '0;
      part_r[DIRECT][bank][0] <= square_part(direct_tap.re);
      part_r[DIRECT][bank][1] <= square_part(direct_tap.im);
      part_r[CROSS][bank][0]  <= square_part(cross_tap.re);
      part_r[CROSS][bank][1]  <= square_part(cross_tap.im);
    end
  end

  // Reduce each path's terms to carry-save form
  for (genvar path = 0; path < N_ROW_PATH; path++) begin : g_reduce
    logic [N_TERM-1:0][SUM_W-1:0] terms;
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] carry;

    always_comb begin
      for (int bank = 0; bank < NBANK; bank++) begin
        for (int part = 0; part < 2; part++) begin
          terms[4*bank+2*part] = SUM_W'(part_r[path][bank][part].squares);
          terms[4*bank+2*part+1] = unsigned'(SUM_W'($signed(part_r[path][bank][part].mixed))) <<
              (SPLIT + 1);
        end
      end
    end

    hd_adapt_csa #(
        .N_ROW(N_TERM),
        .W    (SUM_W)
    ) u_csa (
        .i_rows (terms),
        .o_sum  (sum),
        .o_carry(carry)
    );

    always_ff @(posedge clk_sum) begin
      sum_r[path]   <= sum;
      carry_r[path] <= carry;
    end

    // Accumulate the four phases in carry-save form
    logic [SUM_W-1:0] acc_sum;
    logic [SUM_W-1:0] acc_carry;

    hd_adapt_csa #(
        .N_ROW(4),
        .W    (SUM_W)
    ) u_acc (
        .i_rows({
          sum_first_r ? SUM_W'(0) : acc_sum_r[path],
          sum_first_r ? SUM_W'(0) : acc_carry_r[path],
          sum_r[path],
          carry_r[path]
        }),
        .o_sum(acc_sum),
        .o_carry(acc_carry)
    );

    always_ff @(posedge clk_acc) begin
      acc_sum_r[path]   <= acc_sum;
      acc_carry_r[path] <= acc_carry;
    end
  end

  // Compare, direct minus cross is negative when the cross path is larger
  logic [SUM_W-1:0] diff_sum;
  logic [SUM_W-1:0] diff_carry;
  logic signed [SUM_W-1:0] diff;

  hd_adapt_csa #(
      .N_ROW(5),
      .W    (SUM_W)
  ) u_diff (
      .i_rows({
        acc_sum_r[DIRECT], acc_carry_r[DIRECT], ~acc_sum_r[CROSS], ~acc_carry_r[CROSS], SUM_W'(2)
      }),
      .o_sum(diff_sum),
      .o_carry(diff_carry)
  );

  assign diff = $signed(diff_sum + diff_carry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cross_larger_r <= 1'b0;
    end else if (done_r) begin
      cross_larger_r <= diff[SUM_W-1];
    end
  end

  assign o_cross_larger = cross_larger_r;

`ifndef SYNTHESIS
  // Assertions
  logic run_seen_r;
  logic [1:0] phase_seen_r;

  always_ff @(posedge i_clk) begin
    run_seen_r   <= i_run;
    phase_seen_r <= i_phase;
  end

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && run_seen_r |-> i_phase == phase_seen_r + 2'd1);
`endif

endmodule
