// Acquisition determinant of the butterfly response

module hd_acq_det
  import hd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_test_en,
    input  logic                            i_en,
    input  cfg_acq_t                        i_cfg,
    input  logic                            i_slot_valid,
    input  logic     [      1:0]            i_slot_phase,
    input  symcnt_t                         i_slot_count,
    input  ctap_t    [NPATH-1:0][NTAPS-1:0] i_taps,
    output logic                            o_valid,
    output symcnt_t                         o_count,
    output logic                            o_singular,
    output logic     [ NPOL-1:0]            o_sat
);

  localparam int GROUP = 4;
  localparam int NGROUP = NBANK / GROUP;
  localparam int GROUP_W = TAP_W + 2;
  localparam int TOTAL_W = TAP_W + 4;
  localparam int SUM_W = TAP_W + 6;
  localparam int S_W = 16;
  localparam int A_W = 18;
  localparam int P_W = 2 * A_W;
  localparam int ACC_W = 36;
  localparam int WIN_W = 15;
  localparam int LAST_STEP = 26;
  localparam int STEP_W = 5;
  localparam int HH = 0;
  localparam int HV = 1;
  localparam int VH = 2;
  localparam int VV = 3;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  typedef struct packed {
    logic signed [S_W-1:0] re;
    logic signed [S_W-1:0] im;
  } short_t;

  // Note a window end in the slot before the tap read
  logic [3:0] k_slot;
  logic [WIN_W-1:0] win_mask;
  logic last_phase;
  logic pending_r;
  symcnt_t count_r;
  logic [15:0] det_frac_r;
  logic read_en;
  logic window_end;

  assign k_slot = (i_cfg.metric_win < 4'(ACQ_WIN_MIN)) ? 4'(ACQ_WIN_MIN) : i_cfg.metric_win;
  assign win_mask = ~({WIN_W{1'b1}} << k_slot);
  assign last_phase = i_slot_valid && i_slot_phase == 2'd3;
  assign read_en = pending_r & i_slot_valid;
  assign window_end = &(i_slot_count[WIN_W-1:0] | ~win_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= 1'b0;
      count_r    <= '0;
      det_frac_r <= '0;
    end else if (i_en && last_phase) begin
      pending_r <= window_end;
      if (window_end) begin
        count_r <= i_slot_count;
      end
      if (pending_r) begin
        det_frac_r <= i_cfg.det_frac;
      end
    end
  end

  // Gate the tree and the engine
  logic clk_tree;
  logic clk_engine;
  logic [3:1] tree_vld_r;
  logic run_r;
  logic [2:1] pipe_vld_r;
  logic done_r;

  hd_clock_gate u_gate_tree (
      .i_clk    (i_clk),
      .i_en     ((i_en & (read_en | (|tree_vld_r))) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_tree)
  );

  hd_clock_gate u_gate_engine (
      .i_clk    (i_clk),
      .i_en     ((i_en & (run_r | (|pipe_vld_r) | tree_vld_r[3] | done_r)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_engine)
  );

  // Sum groups of four banks of the taps read in this phase
  logic [3:1][1:0] phase_r;
  logic signed [NPATH-1:0][NGROUP-1:0][1:0][GROUP_W-1:0] group_r;

  always_ff @(posedge clk_tree) begin
    if (!i_rst_n) begin
      tree_vld_r <= '0;
    end else begin
      tree_vld_r <= {tree_vld_r[2:1], read_en};
    end
    phase_r <= {phase_r[2:1], i_slot_phase};
    for (int q = 0; q < NPATH; q++) begin
      for (int g = 0; g < NGROUP; g++) begin
        logic signed [GROUP_W-1:0] group_re;
        logic signed [GROUP_W-1:0] group_im;
        group_re = '0;
        group_im = '0;
        for (int b = GROUP * g; b < GROUP * (g + 1); b++) begin
          group_re = group_re + GROUP_W'(i_taps[q][FOLD*b+int'(i_slot_phase)].re);
          group_im = group_im + GROUP_W'(i_taps[q][FOLD*b+int'(i_slot_phase)].im);
        end
        group_r[q][g][0] <= group_re;
        group_r[q][g][1] <= group_im;
      end
    end
  end

  // Add the groups
  logic signed [NPATH-1:0][1:0][TOTAL_W-1:0] total_r;

  always_ff @(posedge clk_tree) begin
    for (int q = 0; q < NPATH; q++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [TOTAL_W-1:0] total;
        total = '0;
        for (int g = 0; g < NGROUP; g++) begin
          total = total + TOTAL_W'($signed(group_r[q][g][c]));
        end
        total_r[q][c] <= total;
      end
    end
  end

  // Accumulate at DC and at a quarter of the half-symbol rate
  sum_t [NPATH-1:0] dc_r;
  sum_t [NPATH-1:0] quarter_r;

  always_ff @(posedge clk_tree) begin
    if (tree_vld_r[2]) begin
      for (int q = 0; q < NPATH; q++) begin
        logic signed [SUM_W-1:0] part_re;
        logic signed [SUM_W-1:0] part_im;
        logic signed [SUM_W-1:0] rot_re;
        logic signed [SUM_W-1:0] rot_im;
        part_re = SUM_W'($signed(total_r[q][0]));
        part_im = SUM_W'($signed(total_r[q][1]));
        case (phase_r[2])
          2'd0: begin
            rot_re = part_re;
            rot_im = part_im;
          end
          2'd1: begin
            rot_re = part_im;
            rot_im = -part_re;
          end
          2'd2: begin
            rot_re = -part_re;
            rot_im = -part_im;
          end
          default: begin
            rot_re = -part_im;
            rot_im = part_re;
          end
        endcase
        if (phase_r[2] == 2'd0) begin
          dc_r[q]      <= '{re: part_re, im: part_im};
          quarter_r[q] <= '{re: rot_re, im: rot_im};
        end else begin
          dc_r[q]      <= '{re: dc_r[q].re + part_re, im: dc_r[q].im + part_im};
          quarter_r[q] <= '{re: quarter_r[q].re + rot_re, im: quarter_r[q].im + rot_im};
        end
      end
    end
  end

  // Scale and saturate the sums of one frequency
  function automatic logic signed [S_W-1:0] scale(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-4:0] shifted;
    shifted = value[SUM_W-1:3];
    if (shifted > (SUM_W - 3)'(2 ** (S_W - 1) - 1)) begin
      return S_W'(2 ** (S_W - 1) - 1);
    end else if (shifted < -(SUM_W - 3)'(2 ** (S_W - 1))) begin
      return S_W'(-(2 ** (S_W - 1)));
    end
    return S_W'(shifted);
  endfunction

  function automatic logic clips(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-4:0] shifted;
    shifted = value[SUM_W-1:3];
    return shifted > (SUM_W - 3)'(2 ** (S_W - 1) - 1) || shifted < -(SUM_W - 3)'(2 ** (S_W - 1));
  endfunction

  short_t [NPATH-1:0] s_r;
  logic [1:0] row_clip_r;
  logic fr_r;
  logic start;

  assign start = tree_vld_r[3] && phase_r[3] == 2'd3;

  // Step through both frequencies
  logic [STEP_W-1:0] step_r;
  logic [2:1][STEP_W-1:0] pipe_step_r;
  logic next_fr;

  assign next_fr = run_r && step_r == STEP_W'(LAST_STEP) && !fr_r;

  always_ff @(posedge clk_engine) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      step_r     <= '0;
      fr_r       <= 1'b0;
      pipe_vld_r <= '0;
      row_clip_r <= '0;
    end else begin
      pipe_vld_r <= {pipe_vld_r[1], run_r};
      if (start) begin
        run_r      <= 1'b1;
        step_r     <= '0;
        fr_r       <= 1'b0;
        row_clip_r <= '0;
      end else if (run_r) begin
        if (step_r == STEP_W'(LAST_STEP)) begin
          run_r  <= !fr_r;
          fr_r   <= 1'b1;
          step_r <= '0;
        end else begin
          step_r <= step_r + 1'b1;
        end
      end
      if (start || next_fr) begin
        for (int q = 0; q < NPATH; q++) begin
          logic signed [SUM_W-1:0] value_re;
          logic signed [SUM_W-1:0] value_im;
          value_re = start ? dc_r[q].re : quarter_r[q].re;
          value_im = start ? dc_r[q].im : quarter_r[q].im;
          s_r[q] <= '{re: scale(value_re), im: scale(value_im)};
          if (clips(value_re) || clips(value_im)) begin
            row_clip_r[q/2] <= 1'b1;
          end
        end
      end
    end
    pipe_step_r <= {pipe_step_r[1], step_r};
  end

  // Select the operands of each step
  logic signed [ACC_W-1:0] dt_re_r;
  logic signed [ACC_W-1:0] dt_im_r;
  logic [ACC_W-1:0] norm_h_r;
  logic [ACC_W-1:0] norm_v_r;
  logic [ACC_W-1:0] dd_r;
  logic [16:0] gd_r;
  logic [ACC_W-1:0] gdnv_r;
  logic [1:0] singular_r;

  logic signed [A_W-1:0] d_re;
  logic signed [A_W-1:0] d_im;
  logic [16:0] n_h;
  logic [16:0] n_v;

  assign d_re = dt_re_r[A_W+15:16];
  assign d_im = dt_im_r[A_W+15:16];
  assign n_h  = norm_h_r[32:16];
  assign n_v  = norm_v_r[32:16];

  logic signed [A_W-1:0] mul_a;
  logic signed [A_W-1:0] mul_b;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (step_r)
      5'd0: begin
        mul_a = A_W'(s_r[HH].re);
        mul_b = A_W'(s_r[VV].re);
      end
      5'd1: begin
        mul_a = A_W'(s_r[HH].im);
        mul_b = A_W'(s_r[VV].im);
      end
      5'd2: begin
        mul_a = A_W'(s_r[HH].re);
        mul_b = A_W'(s_r[VV].im);
      end
      5'd3: begin
        mul_a = A_W'(s_r[HH].im);
        mul_b = A_W'(s_r[VV].re);
      end
      5'd4: begin
        mul_a = A_W'(s_r[HV].re);
        mul_b = A_W'(s_r[VH].re);
      end
      5'd5: begin
        mul_a = A_W'(s_r[HV].im);
        mul_b = A_W'(s_r[VH].im);
      end
      5'd6: begin
        mul_a = A_W'(s_r[HV].re);
        mul_b = A_W'(s_r[VH].im);
      end
      5'd7: begin
        mul_a = A_W'(s_r[HV].im);
        mul_b = A_W'(s_r[VH].re);
      end
      5'd8, 5'd9, 5'd10, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15: begin
        mul_a = step_r[0] ? A_W'(s_r[step_r[2:1]].im) : A_W'(s_r[step_r[2:1]].re);
        mul_b = mul_a;
      end
      5'd18: begin
        mul_a = d_re;
        mul_b = d_re;
      end
      5'd19: begin
        mul_a = d_im;
        mul_b = d_im;
      end
      5'd20: begin
        mul_a = A_W'(det_frac_r);
        mul_b = A_W'(n_h);
      end
      5'd23: begin
        mul_a = A_W'(gd_r);
        mul_b = A_W'(n_v);
      end
      default: begin
        mul_a = '0;
        mul_b = '0;
      end
    endcase
  end

  logic signed [  P_W-1:0] product;
  logic signed [ACC_W-1:0] product_wide;

  hd_acq_mul #(
      .A_W (A_W),
      .B_W (A_W),
      .LO_W(9)
  ) u_mul (
      .i_clk(clk_engine),
      .i_a  (mul_a),
      .i_b  (mul_b),
      .o_p  (product)
  );

  assign product_wide = ACC_W'(product);

  // Collect the products
  always_ff @(posedge clk_engine) begin
    if (run_r && step_r == '0) begin
      dt_re_r  <= '0;
      dt_im_r  <= '0;
      norm_h_r <= '0;
      norm_v_r <= '0;
      dd_r     <= '0;
    end
    if (pipe_vld_r[2]) begin
      case (pipe_step_r[2])
        5'd0, 5'd5: dt_re_r <= dt_re_r + product_wide;
        5'd1, 5'd4: dt_re_r <= dt_re_r - product_wide;
        5'd2, 5'd3: dt_im_r <= dt_im_r + product_wide;
        5'd6, 5'd7: dt_im_r <= dt_im_r - product_wide;
        5'd8, 5'd9, 5'd10, 5'd11: norm_h_r <= norm_h_r + unsigned'(product_wide);
        5'd12, 5'd13, 5'd14, 5'd15: norm_v_r <= norm_v_r + unsigned'(product_wide);
        5'd18, 5'd19: dd_r <= dd_r + unsigned'(product_wide);
        5'd20: gd_r <= unsigned'(product_wide[32:16]);
        5'd23: gdnv_r <= unsigned'(product_wide);
        default: ;
      endcase
    end
  end

  // Decide per frequency, then for the window
  always_ff @(posedge clk_engine) begin
    if (!i_rst_n) begin
      singular_r <= '0;
      done_r     <= 1'b0;
    end else begin
      done_r <= run_r && fr_r && step_r == STEP_W'(LAST_STEP);
      if (run_r && step_r == STEP_W'(LAST_STEP)) begin
        singular_r[fr_r] <= dd_r < gdnv_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid    <= 1'b0;
      o_singular <= 1'b0;
      o_count    <= '0;
      o_sat      <= '0;
    end else begin
      o_valid <= done_r;
      o_sat   <= done_r ? NPOL'(row_clip_r) : '0;
      if (done_r) begin
        o_singular <= &singular_r;
        o_count    <= count_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !run_r);

  a_read_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_en |-> i_slot_phase == phase_r[1] + 2'd1 || i_slot_phase == 2'd0);

  // Decide a frequency only after its last product
  logic [1:0] singular_seen_r;
  logic decide_seen_r;

  always_ff @(posedge i_clk) begin
    singular_seen_r <= singular_r;
    decide_seen_r   <= run_r && step_r == STEP_W'(LAST_STEP);
  end

  a_decide_at_last_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      singular_r != singular_seen_r |-> decide_seen_r);

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_en |=> $stable({pending_r, count_r, det_frac_r, tree_vld_r, run_r, group_r, total_r, singular_r}))
  else $error("hd_acq_det: state changed with the unit enable low");
`endif

endmodule
