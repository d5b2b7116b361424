// Butterfly equalizer filter

module hd_feq
  import hd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_test_en,
    input  logic                           i_en,
    input  logic    [NPATH-1:0][NBANK-1:0] i_bank_en,
    input  logic                           i_hs_strobe,
    input  logic                           i_hs_last,
    input  cplx_t   [ NPOL-1:0]            i_hs_data,
    input  ctap_t   [NPATH-1:0][NTAPS-1:0] i_taps,
    output ctap_t   [NPATH-1:0][NBANK-1:0] o_phase_taps,
    input  logic                           i_commit_arm,
    output logic                           o_slot_start,
    output logic                           o_slot_valid,
    output logic    [      1:0]            o_slot_phase,
    output symcnt_t                        o_slot_count,
    output cplx_t   [ NPOL-1:0][NBANK-1:0] o_reg_x,
    output logic                           o_valid,
    output cplx_t   [ NPOL-1:0]            o_y,
    output meta_t                          o_meta,
    output logic    [ NPOL-1:0]            o_sat
);

  localparam int LINE_LEN = NTAPS + 2 * D_ADAPT;
  localparam int LINE_PAIRS = LINE_LEN / 2;
  localparam int PATHS_PER_OUT = NPATH / NPOL;
  localparam int N_LEAF = PATHS_PER_OUT * NBANK;
  localparam int N_LEVEL = $clog2(N_LEAF);
  localparam int LANE_W = SMP_W + TAP_W + 1;
  localparam int TREE_W = LANE_W + N_LEVEL;
  localparam int ACC_W = 44;
  localparam int CTL_DEPTH = 3;

  // Specified latency from the slot start to the output
  localparam int LATENCY = 9 + N_LEVEL;
  localparam int OUT_STAGES = LATENCY - CTL_DEPTH - 4;
  localparam int META_DEPTH = 4;
  localparam int META_PTR_W = $clog2(META_DEPTH);
  localparam int DIGITS = SMP_W / 2;
  localparam int PICK_W = TAP_W + 1;
  localparam logic signed [ACC_W-1:0] ROUND_BIAS = ACC_W'(1) <<< (TAP_FRAC - 1);

  // Sign offsets of the lane rows, two products per part and lane, over the four phases
  function automatic logic [ACC_W-1:0] slot_offset();
    logic [ACC_W-1:0] offset;
    offset = '0;
    for (int j = 0; j < DIGITS; j++) begin
      offset = offset + (ACC_W'(1) << (PICK_W - 1 + 2 * j));
    end
    return offset * ACC_W'(2 * N_LEAF * FOLD);
  endfunction

  localparam logic [ACC_W-1:0] ACC_START = ROUND_BIAS - slot_offset();
  localparam logic signed [ACC_W-TAP_FRAC-1:0] Y_MAX = (ACC_W - TAP_FRAC)'(2 ** (SMP_W - 1) - 1);
  localparam logic signed [ACC_W-TAP_FRAC-1:0] Y_MIN = -(ACC_W - TAP_FRAC)'(2 ** (SMP_W - 1));

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ACC_W-TAP_FRAC-1:0] scaled_t;

  // Slot control
  logic pair_r;
  logic slot_valid_r;
  logic [1:0] phase_r;
  symcnt_t count_r;

  // Sample path
  logic clk_mid;
  logic clk_ontime;
  logic clk_line;
  cplx_t [NPOL-1:0] stage_mid_r;
  cplx_t [NPOL-1:0] stage_ontime_r;
  cplx_t [NPOL-1:0][LINE_LEN-1:0] line_r;
  logic [LINE_PAIRS-1:0] filled_r;

  // MAC lanes and trees
  logic [NLANE-1:0][LANE_W-1:0] lane_re_sum;
  logic [NLANE-1:0][LANE_W-1:0] lane_re_carry;
  logic [NLANE-1:0][LANE_W-1:0] lane_im_sum;
  logic [NLANE-1:0][LANE_W-1:0] lane_im_carry;
  logic [CTL_DEPTH-1:0] ctl_vld_r;
  logic [CTL_DEPTH-1:0] ctl_first_r;
  logic [CTL_DEPTH-1:0] ctl_last_r;
  logic [NPOL-1:0] tree_vld;
  logic [NPOL-1:0][TREE_W-1:0] tree_re_sum;
  logic [NPOL-1:0][TREE_W-1:0] tree_re_carry;
  logic [NPOL-1:0][TREE_W-1:0] tree_im_sum;
  logic [NPOL-1:0][TREE_W-1:0] tree_im_carry;

  // Accumulator and output
  logic clk_acc;
  logic clk_meta;
  logic clk_meta_out;
  acc_t [NPOL-1:0] acc_re_r;
  acc_t [NPOL-1:0] acc_im_r;
  logic acc_done_r;
  logic [OUT_STAGES-1:0] out_vld_r;
  logic meta_take;
  meta_t meta_r;
  meta_t [META_DEPTH-1:0] meta_queue_r;
  logic [META_PTR_W-1:0] meta_wr_r;
  logic [META_PTR_W-1:0] meta_rd_r;

  // Pair complete, slot starts two cycles later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= 1'b0;
    end else begin
      pair_r <= i_hs_strobe & i_hs_last;
    end
  end

  // Slot phase and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      phase_r      <= 2'd0;
      count_r      <= '0;
    end else begin
      if (pair_r) begin
        slot_valid_r <= 1'b1;
        phase_r      <= 2'd0;
      end else if (slot_valid_r) begin
        phase_r <= phase_r + 2'd1;
        if (phase_r == 2'd3) begin
          slot_valid_r <= 1'b0;
        end
      end
      if (slot_valid_r && phase_r == 2'd3) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  assign o_slot_start = slot_valid_r & (phase_r == 2'd0);
  assign o_slot_valid = slot_valid_r;
  assign o_slot_phase = phase_r;
  assign o_slot_count = count_r;

  // Staging clock gates
  hd_clock_gate u_gate_mid (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_hs_strobe & ~i_hs_last) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mid)
  );

  hd_clock_gate u_gate_ontime (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_hs_strobe & i_hs_last) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_ontime)
  );

  hd_clock_gate u_gate_line (
      .i_clk    (i_clk),
      .i_en     ((i_en & pair_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_line)
  );

  // Stage the pair
  always_ff @(posedge clk_mid) begin
    stage_mid_r <= i_hs_data;
  end

  always_ff @(posedge clk_ontime) begin
    stage_ontime_r <= i_hs_data;
  end

  // Shift the delay line by one pair
  always_ff @(posedge clk_line) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      line_r[pol][0] <= stage_ontime_r[pol];
      line_r[pol][1] <= stage_mid_r[pol];
      for (int k = 2; k < LINE_LEN; k++) begin
        line_r[pol][k] <= line_r[pol][k-2];
      end
    end
  end

  // Mark filled pair positions
  // The samples themselves are not reset. A position whose bit is low reads as zero,
  // so the output after either reset does not depend on what the line held before.
  always_ff @(posedge clk_line) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= {filled_r[LINE_PAIRS-2:0], 1'b1};
    end
  end

  // Present the delayed regressor
  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int bank = 0; bank < NBANK; bank++) begin
        if (filled_r[D_ADAPT+FOLD/2*bank+int'(phase_r[1])]) begin
          o_reg_x[pol][bank] = line_r[pol][2*D_ADAPT+FOLD*bank+int'(phase_r)];
        end else begin
          o_reg_x[pol][bank] = '0;
        end
      end
    end
  end

  // MAC lanes, one per path and bank
  // The tap each lane reads in this phase also feeds the bank energy walk of hd_adapt.
  for (genvar path = 0; path < NPATH; path++) begin : g_path
    for (genvar bank = 0; bank < NBANK; bank++) begin : g_bank
      assign o_phase_taps[path][bank] = i_taps[path][FOLD*bank+int'(phase_r)];

      hd_feq_lane #(
          .LANE_W(LANE_W)
      ) u_lane (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_test_en(i_test_en),
          .i_en(i_en),
          .i_valid(slot_valid_r & i_bank_en[path][bank] & filled_r[FOLD/2*bank+int'(phase_r[1])]),
          .i_x(line_r[path%NPOL][FOLD*bank+int'(phase_r)]),
          .i_w(o_phase_taps[path][bank]),
          .o_re_sum(lane_re_sum[NBANK*path+bank]),
          .o_re_carry(lane_re_carry[NBANK*path+bank]),
          .o_im_sum(lane_im_sum[NBANK*path+bank]),
          .o_im_carry(lane_im_carry[NBANK*path+bank])
      );
    end
  end

  // Control pipeline alongside the lanes and trees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_vld_r   <= '0;
      ctl_first_r <= '0;
      ctl_last_r  <= '0;
    end else begin
      ctl_vld_r   <= {ctl_vld_r[CTL_DEPTH-2:0], slot_valid_r};
      ctl_first_r <= {ctl_first_r[CTL_DEPTH-2:0], slot_valid_r & (phase_r == 2'd0)};
      ctl_last_r  <= {ctl_last_r[CTL_DEPTH-2:0], slot_valid_r & (phase_r == 2'd3)};
    end
  end

  // Adder tree per output, its two paths side by side
  for (genvar pol = 0; pol < NPOL; pol++) begin : g_tree
    logic [2*N_LEAF-1:0][LANE_W-1:0] re_rows;
    logic [2*N_LEAF-1:0][LANE_W-1:0] im_rows;

    for (genvar leaf = 0; leaf < N_LEAF; leaf++) begin : g_leaf
      assign re_rows[2*leaf]   = lane_re_sum[N_LEAF*pol+leaf];
      assign re_rows[2*leaf+1] = lane_re_carry[N_LEAF*pol+leaf];
      assign im_rows[2*leaf]   = lane_im_sum[N_LEAF*pol+leaf];
      assign im_rows[2*leaf+1] = lane_im_carry[N_LEAF*pol+leaf];
    end

    hd_feq_tree #(
        .N_ROW(2 * N_LEAF),
        .IN_W (LANE_W),
        .OUT_W(TREE_W)
    ) u_tree (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_test_en (i_test_en),
        .i_en      (i_en),
        .i_valid   (ctl_vld_r[0]),
        .i_re      (re_rows),
        .i_im      (im_rows),
        .o_valid   (tree_vld[pol]),
        .o_re_sum  (tree_re_sum[pol]),
        .o_re_carry(tree_re_carry[pol]),
        .o_im_sum  (tree_im_sum[pol]),
        .o_im_carry(tree_im_carry[pol])
    );
  end

  // Accumulate the four phases
  hd_clock_gate u_gate_acc (
      .i_clk    (i_clk),
      .i_en     ((i_en & ctl_vld_r[CTL_DEPTH-1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_acc)
  );

  // The tree sums are positive and carry the lane offsets, which the start value takes back.
  // Every sum is taken modulo 2^ACC_W, and the true result fits, so it comes out exact.
  always_ff @(posedge clk_acc) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      acc_re_r[pol] <= (ctl_first_r[CTL_DEPTH-1] ? ACC_START : acc_re_r[pol]) +
          ACC_W'(tree_re_sum[pol]) + ACC_W'(tree_re_carry[pol]);
      acc_im_r[pol] <= (ctl_first_r[CTL_DEPTH-1] ? ACC_START : acc_im_r[pol]) +
          ACC_W'(tree_im_sum[pol]) + ACC_W'(tree_im_carry[pol]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_done_r <= 1'b0;
      out_vld_r  <= '0;
    end else begin
      acc_done_r <= ctl_vld_r[CTL_DEPTH-1] & ctl_last_r[CTL_DEPTH-1];
      out_vld_r  <= {out_vld_r[OUT_STAGES-2:0], acc_done_r};
    end
  end

  // Scale, round and saturate
  function automatic smp_t saturate(acc_t value);
    scaled_t scaled;
    scaled = scaled_t'(value >>> TAP_FRAC);
    if (scaled > Y_MAX) begin
      return smp_t'(Y_MAX);
    end else if (scaled < Y_MIN) begin
      return smp_t'(Y_MIN);
    end
    return smp_t'(scaled);
  endfunction

  function automatic logic clipped(acc_t value);
    scaled_t scaled;
    scaled = scaled_t'(value >>> TAP_FRAC);
    return (scaled > Y_MAX) || (scaled < Y_MIN);
  endfunction

  // Output stages
  // The datapath is shorter than the specified latency, so the saturated result waits here.
  // Users of the filter and the model count on the latency.
  for (genvar stage = 0; stage < OUT_STAGES; stage++) begin : g_out
    logic stage_load;
    logic clk_stage;
    cplx_t [NPOL-1:0] y_r;
    logic [NPOL-1:0] sat_r;

    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & stage_load) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_stage)
    );

    if (stage == 0) begin : g_first
      assign stage_load = acc_done_r;

      always_ff @(posedge clk_stage) begin
        for (int pol = 0; pol < NPOL; pol++) begin
          y_r[pol].re <= saturate(acc_re_r[pol]);
          y_r[pol].im <= saturate(acc_im_r[pol]);
          sat_r[pol]  <= clipped(acc_re_r[pol]) | clipped(acc_im_r[pol]);
        end
      end
    end else begin : g_next
      assign stage_load = out_vld_r[stage-1];

      always_ff @(posedge clk_stage) begin
        y_r   <= g_out[stage-1].y_r;
        sat_r <= g_out[stage-1].sat_r;
      end
    end
  end

  // Take the metadata one cycle before the output
  assign meta_take = out_vld_r[OUT_STAGES-2];

  hd_clock_gate u_gate_meta_out (
      .i_clk    (i_clk),
      .i_en     ((i_en & meta_take) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_meta_out)
  );

  always_ff @(posedge clk_meta_out) begin
    meta_r <= meta_queue_r[meta_rd_r];
  end

  // Metadata queue from slot start to output
  hd_clock_gate u_gate_meta (
      .i_clk    (i_clk),
      .i_en     ((i_en & o_slot_start) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_meta)
  );

  always_ff @(posedge clk_meta) begin
    meta_queue_r[meta_wr_r] <= '{count: count_r, tag: i_commit_arm};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_wr_r <= '0;
      meta_rd_r <= '0;
    end else begin
      if (o_slot_start) begin
        meta_wr_r <= meta_wr_r + 1'b1;
      end
      if (meta_take) begin
        meta_rd_r <= meta_rd_r + 1'b1;
      end
    end
  end

  assign o_valid = out_vld_r[OUT_STAGES-1];
  assign o_y     = g_out[OUT_STAGES-1].y_r;
  assign o_sat   = out_vld_r[OUT_STAGES-1] ? g_out[OUT_STAGES-1].sat_r : '0;
  assign o_meta  = meta_r;

`ifndef SYNTHESIS
  // Assertions
  logic [META_PTR_W:0] meta_level_r;
  logic count_check_r;
  symcnt_t count_seen_r;

  always_ff @(posedge i_clk) begin
    count_check_r <= i_rst_n;
    count_seen_r  <= o_slot_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_level_r <= '0;
    end else begin
      meta_level_r <= meta_level_r + (META_PTR_W + 1)'(o_slot_start) - (META_PTR_W + 1)'(meta_take);
    end
  end

  a_slot_four_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_start |-> o_slot_valid && o_slot_phase == 2'd0
      ##1 o_slot_valid && o_slot_phase == 2'd1
      ##1 o_slot_valid && o_slot_phase == 2'd2
      ##1 o_slot_valid && o_slot_phase == 2'd3);

  a_slot_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_r |-> !(slot_valid_r && phase_r != 2'd3));

  a_staging_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hs_strobe && i_hs_last |-> !pair_r && !(slot_valid_r && phase_r < 2'd2));

  a_valid_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_start |-> ##LATENCY o_valid);

  // The checks below reach back over the whole filter latency
  // verilator lint_off TICKCOUNT
  a_valid_from_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      o_slot_start, LATENCY
  ));

  a_meta_follows_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_meta.count == $past(
      o_slot_count, LATENCY
  ) && o_meta.tag == $past(
      i_commit_arm, LATENCY
  ));

  // verilator lint_on TICKCOUNT

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_check_r && o_slot_count != count_seen_r |-> o_slot_count == count_seen_r + 1'b1);

  a_meta_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_level_r <= (META_PTR_W + 1)'(unsigned'(META_DEPTH)));

  logic [LINE_PAIRS-1:0] filled_next;
  logic filled_contiguous;
  assign filled_next = filled_r + 1'b1;
  assign filled_contiguous = (filled_r & filled_next) == '0;

  a_filled_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_contiguous);

  a_tree_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tree_vld == {NPOL{ctl_vld_r[CTL_DEPTH-1]}});

  initial begin
    assert (OUT_STAGES >= 2);
  end
`endif

endmodule
