// Acquisition window comparisons on one shared multiplier

module hd_acq_cmp
  import hd_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_test_en,
    input  logic                                     i_en,
    input  logic                                     i_start,
    input  symcnt_t                                  i_count,
    input  logic        [     3:0]                   i_k,
    input  order_t                                   i_order,
    input  logic        [    23:0]                   i_disp_open,
    input  logic        [    15:0]                   i_kurt_frac,
    input  logic        [    15:0]                   i_line_frac,
    input  logic        [ACQ_GEARS-2:0][23:0]        i_disp_gear,
    input  logic        [NPOL-1:0][  ACQ_TERM_W-1:0] i_pow,
    input  logic        [NPOL-1:0][ACQ_METRIC_W-1:0] i_kurt,
    input  logic        [NPOL-1:0][ACQ_METRIC_W-1:0] i_disp,
    input  logic signed [NPOL-1:0][  ACQ_CORR_W-1:0] i_cr,
    input  logic signed [NPOL-1:0][  ACQ_CORR_W-1:0] i_ci,
    output logic                                     o_valid,
    output symcnt_t                                  o_count,
    output logic        [     3:0]                   o_k,
    output logic        [NPOL-1:0]                   o_open,
    output logic        [NPOL-1:0]                   o_ring,
    output logic        [NPOL-1:0]                   o_line,
    output logic        [ACQ_GEARS-2:0][NPOL-1:0]    o_calm,
    output acq_gain_t   [NPOL-1:0]                   o_gain
);

  localparam int A_W = 25;
  localparam int B_W = 18;
  localparam int P_W = A_W + B_W;
  localparam int NOP = 29;
  localparam int OP_W = 5;
  localparam int LAST_OP = NOP - 1;

  // Name the operations in their order
  typedef enum logic [OP_W-1:0] {
    OP_TK  = 5'd0,
    OP_H0  = 5'd1,
    OP_LP0 = 5'd2,
    OP_CR0 = 5'd3,
    OP_CI0 = 5'd4,
    OP_H1  = 5'd5,
    OP_LP1 = 5'd6,
    OP_CR1 = 5'd7,
    OP_CI1 = 5'd8,
    OP_G0  = 5'd9,
    OP_G1  = 5'd10,
    OP_HP0 = 5'd11,
    OP_LL0 = 5'd12,
    OP_HP1 = 5'd13,
    OP_LL1 = 5'd14,
    OP_GP0 = 5'd15,
    OP_GP1 = 5'd16,
    OP_HG00 = 5'd17,
    OP_HG01 = 5'd18,
    OP_HG10 = 5'd19,
    OP_HG11 = 5'd20,
    OP_HG20 = 5'd21,
    OP_HG21 = 5'd22,
    OP_CP00 = 5'd23,
    OP_CP01 = 5'd24,
    OP_CP10 = 5'd25,
    OP_CP11 = 5'd26,
    OP_CP20 = 5'd27,
    OP_CP21 = 5'd28
  } op_e;

  // Gear and polarization of the gear level operations, which run in that order
  function automatic logic [2:0] gear_slot(input logic [OP_W-1:0] op);
    return (op >= OP_W'(OP_CP00)) ? 3'(op - OP_W'(OP_CP00)) : 3'(op - OP_W'(OP_HG00));
  endfunction

  logic clk_cmp;
  logic run_r;
  logic [OP_W-1:0] op_r;
  logic [2:1] pipe_vld_r;
  op_e [2:1] pipe_op_r;
  logic flag_r;
  logic busy;

  assign busy = i_start | run_r | (|pipe_vld_r) | flag_r;

  hd_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     ((i_en & busy) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cmp)
  );

  // Hold the operands, padded to two polarizations
  logic [1:0][ACQ_TERM_W-1:0] pow_r;
  logic [1:0][ACQ_METRIC_W-1:0] kurt_r;
  logic [1:0][ACQ_METRIC_W-1:0] disp_r;
  logic signed [1:0][ACQ_CORR_W-1:0] cr_r;
  logic signed [1:0][ACQ_CORR_W-1:0] ci_r;
  logic [23:0] disp_open_r;
  logic [15:0] kurt_frac_r;
  logic [15:0] line_frac_r;
  logic [ACQ_GEARS-2:0][23:0] disp_gear_r;
  order_t order_r;

  always_ff @(posedge clk_cmp) begin
    if (i_start) begin
      pow_r  <= '0;
      kurt_r <= '0;
      disp_r <= '0;
      cr_r   <= '0;
      ci_r   <= '0;
      for (int p = 0; p < NPOL; p++) begin
        pow_r[p]  <= i_pow[p];
        kurt_r[p] <= i_kurt[p];
        disp_r[p] <= i_disp[p];
        cr_r[p]   <= i_cr[p];
        ci_r[p]   <= i_ci[p];
      end
      disp_open_r <= i_disp_open;
      kurt_frac_r <= i_kurt_frac;
      line_frac_r <= i_line_frac;
      disp_gear_r <= i_disp_gear;
      order_r     <= i_order;
    end
  end

  // Step through the operations
  always_ff @(posedge clk_cmp) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      op_r       <= '0;
      pipe_vld_r <= '0;
    end else begin
      pipe_vld_r <= {pipe_vld_r[1], run_r};
      if (i_start) begin
        run_r <= 1'b1;
        op_r  <= '0;
      end else if (run_r) begin
        run_r <= op_r != OP_W'(LAST_OP);
        op_r  <= op_r + 1'b1;
      end
    end
    pipe_op_r <= {pipe_op_r[1], op_e'(op_r)};
  end

  // Keep the intermediate results
  logic [15:0] tk_r;
  logic [1:0][23:0] h_r;
  logic [1:0][16:0] g_r;
  logic [1:0][15:0] lp_r;
  logic [1:0][39:0] hp_r;
  logic [1:0][33:0] gp_r;
  logic [1:0][33:0] ll_r;
  logic [1:0][32:0] cr_sq_r;
  logic [1:0][32:0] ci_sq_r;
  logic [ACQ_GEARS-2:0][1:0][23:0] hg_r;
  logic [ACQ_GEARS-2:0][1:0][39:0] cp_r;
  logic [2:0] slot;
  logic [2:0] slot_done;

  assign slot = gear_slot(op_r);
  assign slot_done = gear_slot(pipe_op_r[2]);

  // Select the operands of the current operation
  logic signed [A_W-1:0] mul_a;
  logic signed [B_W-1:0] mul_b;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (op_e'(op_r))
      OP_TK: begin
        mul_a = A_W'(kurt_frac_r);
        mul_b = B_W'(ACQ_KURT_X[order_r]);
      end
      OP_H0, OP_H1: begin
        mul_a = A_W'(disp_open_r);
        mul_b = B_W'(pow_r[op_r==OP_H1]);
      end
      OP_LP0, OP_LP1: begin
        mul_a = A_W'(line_frac_r);
        mul_b = B_W'(pow_r[op_r==OP_LP1]);
      end
      OP_CR0, OP_CR1: begin
        mul_a = A_W'($signed(cr_r[op_r==OP_CR1]));
        mul_b = B_W'($signed(cr_r[op_r==OP_CR1]));
      end
      OP_CI0, OP_CI1: begin
        mul_a = A_W'($signed(ci_r[op_r==OP_CI1]));
        mul_b = B_W'($signed(ci_r[op_r==OP_CI1]));
      end
      OP_G0, OP_G1: begin
        mul_a = A_W'(17'h10000 + 17'(tk_r));
        mul_b = B_W'(pow_r[op_r==OP_G1]);
      end
      OP_HP0, OP_HP1: begin
        mul_a = A_W'(h_r[op_r==OP_HP1]);
        mul_b = B_W'(pow_r[op_r==OP_HP1]);
      end
      OP_LL0, OP_LL1: begin
        mul_a = A_W'(lp_r[op_r==OP_LL1]);
        mul_b = B_W'(lp_r[op_r==OP_LL1]);
      end
      OP_GP0, OP_GP1: begin
        mul_a = A_W'(g_r[op_r==OP_GP1]);
        mul_b = B_W'(pow_r[op_r==OP_GP1]);
      end
      OP_HG00, OP_HG01, OP_HG10, OP_HG11, OP_HG20, OP_HG21: begin
        mul_a = A_W'(disp_gear_r[slot[2:1]]);
        mul_b = B_W'(pow_r[slot[0]]);
      end
      OP_CP00, OP_CP01, OP_CP10, OP_CP11, OP_CP20, OP_CP21: begin
        mul_a = A_W'(hg_r[slot[2:1]][slot[0]]);
        mul_b = B_W'(pow_r[slot[0]]);
      end
      default: begin
        mul_a = '0;
        mul_b = '0;
      end
    endcase
  end

  logic signed [P_W-1:0] product;
  logic [P_W-1:0] product_u;

  hd_acq_mul #(
      .A_W (A_W),
      .B_W (B_W),
      .LO_W(9)
  ) u_mul (
      .i_clk(clk_cmp),
      .i_a  (mul_a),
      .i_b  (mul_b),
      .o_p  (product)
  );

  assign product_u = unsigned'(product);

  // Store each product where its operation puts it
  always_ff @(posedge clk_cmp) begin
    if (pipe_vld_r[2]) begin
      case (pipe_op_r[2])
        OP_TK:   tk_r <= product_u[31:16];
        OP_H0:   h_r[0] <= product_u[39:16];
        OP_H1:   h_r[1] <= product_u[39:16];
        OP_LP0:  lp_r[0] <= product_u[31:16];
        OP_LP1:  lp_r[1] <= product_u[31:16];
        OP_CR0:  cr_sq_r[0] <= product_u[32:0];
        OP_CR1:  cr_sq_r[1] <= product_u[32:0];
        OP_CI0:  ci_sq_r[0] <= product_u[32:0];
        OP_CI1:  ci_sq_r[1] <= product_u[32:0];
        OP_G0:   g_r[0] <= product_u[32:16];
        OP_G1:   g_r[1] <= product_u[32:16];
        OP_HP0:  hp_r[0] <= product_u[39:0];
        OP_HP1:  hp_r[1] <= product_u[39:0];
        OP_LL0:  ll_r[0] <= product_u[33:0];
        OP_LL1:  ll_r[1] <= product_u[33:0];
        OP_GP0:  gp_r[0] <= product_u[33:0];
        OP_GP1:  gp_r[1] <= product_u[33:0];
        OP_HG00, OP_HG01, OP_HG10, OP_HG11, OP_HG20, OP_HG21:
        hg_r[slot_done[2:1]][slot_done[0]] <= product_u[39:16];
        OP_CP00, OP_CP01, OP_CP10, OP_CP11, OP_CP20, OP_CP21:
        cp_r[slot_done[2:1]][slot_done[0]] <= product_u[39:0];
        default: ;
      endcase
    end
  end

  // Pick the centre gain that brings the power near the mean symbol energy
  function automatic acq_gain_t gain_of(input logic [ACQ_TERM_W-1:0] pow);
    logic [ACQ_TERM_W+2:0] six;
    logic [ACQ_TERM_W+2:0] five;
    six  = {pow, 2'b0} + {1'b0, pow, 1'b0};
    five = {pow, 2'b0} + {2'b0, pow};
    if (six < (ACQ_TERM_W + 3)'(2 ** 13)) begin
      return 2'd3;
    end else if (five < (ACQ_TERM_W + 3)'(2 ** 14)) begin
      return 2'd2;
    end
    return ACQ_GAIN_ONE;
  endfunction

  // Compare after the last product
  logic flag_due;
  symcnt_t count_r;
  logic [3:0] k_r;

  assign flag_due = pipe_vld_r[2] && pipe_op_r[2] == OP_CP21;

  always_ff @(posedge clk_cmp) begin
    if (i_start) begin
      count_r <= i_count;
      k_r     <= i_k;
    end
  end

  always_ff @(posedge clk_cmp) begin
    if (!i_rst_n) begin
      flag_r  <= 1'b0;
      o_open  <= '0;
      o_ring  <= '0;
      o_line  <= '0;
      o_calm  <= '0;
      o_gain  <= {NPOL{ACQ_GAIN_ONE}};
      o_count <= '0;
      o_k     <= '0;
    end else begin
      flag_r <= flag_due;
      if (flag_r) begin
        for (int p = 0; p < NPOL; p++) begin
          o_open[p] <= {disp_r[p], 16'b0} < hp_r[p];
          o_ring[p] <= (tk_r != '0) && (34'({kurt_r[p], 8'b0}) < gp_r[p]);
          o_line[p] <= (line_frac_r != '0) && (34'(cr_sq_r[p]) + 34'(ci_sq_r[p]) > ll_r[p]);
          o_gain[p] <= gain_of(pow_r[p]);
          for (int g = 0; g < ACQ_GEARS - 1; g++) begin
            o_calm[g][p] <= {disp_r[p], 16'b0} < cp_r[g][p];
          end
        end
        o_count <= count_r;
        o_k     <= k_r;
      end
    end
  end

  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= flag_r;
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r && !(|pipe_vld_r));
`endif

endmodule
