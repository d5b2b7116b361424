// Carrier loop of one polarization

module hd_carrier_loop
  import hd_pkg::*;
#(
    parameter int ROT_STAGES = 10,
    parameter int DEC_STAGES = 7,
    parameter int PUSH_STAGE = CAR_FD_PUSH
) (
    input  logic                               i_rst_n,
    input  logic        [        ROT_STAGES:1] i_clk_rot,
    input  logic        [        DEC_STAGES:1] i_clk_dec,
    input  logic        [PUSH_STAGE:CAR_FD_EN] i_clk_fd,
    input  logic                               i_clk_scale_first,
    input  logic                               i_clk_scale_second,
    input  logic                               i_clk_ref_first,
    input  logic                               i_clk_ref_second,
    input  logic                               i_clk_cross_first,
    input  logic                               i_clk_cross_second,
    input  logic                               i_clk_age,
    input  logic                               i_clk_rot_first,
    input  logic                               i_clk_rot_second,
    input  logic                               i_clk_err_first,
    input  logic                               i_clk_err_second,
    input  logic                               i_clk_index_first,
    input  logic                               i_clk_index_second,
    input  logic                               i_clk_queue,
    input  logic                               i_clk_store,
    input  logic        [                 4:1] i_clk_src,
    input  logic                               i_rot_direct,
    input  logic                               i_rot_mirror,
    input  logic                               i_err_mirror,
    input  logic                               i_err_detect,
    input  logic                               i_scale_second,
    input  logic                               i_ref_second,
    input  logic                               i_cross_second,
    input  logic                               i_pop,
    input  logic                               i_push,
    input  logic                               i_store_push,
    input  logic                               i_store_pop,
    input  logic                               i_src_pop,
    input  logic                               i_reload,
    input  logic                               i_open,
    input  logic                               i_restart_base,
    input  logic                               i_keep,
    input  logic                               i_restart_phase,
    input  logic                               i_load,
    input  logic signed [     CAR_PHASE_W-1:0] i_delta,
    input  step_t                              i_kp,
    input  step_t                              i_ki,
    input  step_t                              i_kf,
    input  logic signed [                23:0] i_freq_init,
    input  logic signed [                23:0] i_freq_reset,
    input  order_t                             i_fd_order,
    input  logic        [    CAR_RING_W_W-1:0] i_fd_ring_width,
    input  logic        [                 4:0] i_fd_span,
    input  logic                               i_fd_mode_age,
    input  logic                               i_fd_restart_age,
    input  logic                               i_push_mode,
    input  logic                               i_push_quiet,
    input  order_t                             i_dd_order,
    input  logic                               i_dd_weight,
    input  cplx_t                              i_y,
    input  cplx_t                              i_dec,
    input  cplx_t                              i_dec_err,
    input  cplx_t                              i_dfe_z,
    output cplx_t                              o_z,
    output logic                               o_sat_rot,
    output logic                               o_sat_loop,
    output cplx_t                              o_err,
    output cplx_t                              o_z_back,
    output logic                               o_sat_err,
    output logic                               o_sat_fd,
    output logic        [                23:0] o_freq,
    output logic        [                15:0] o_phase
);

  localparam int PD_W = CAR_PD_W;
  localparam int GAIN_W = PD_W + 5;
  localparam int FRAC_W = 8;
  localparam int INC_W = GAIN_W + FRAC_W;
  localparam int FGAIN_W = CAR_FD_W + 5;
  localparam int FINC_W = FGAIN_W + FRAC_W;
  localparam int INTEG_W = 32;
  localparam int PHASE_W = CAR_PHASE_W;
  localparam longint INTEG_MAX = (64'sd1 <<< (INTEG_W - 1)) - 64'sd1;
  localparam longint INTEG_MIN = -(64'sd1 <<< (INTEG_W - 1));
  localparam int QUEUE_DEPTH = 2 ** $clog2(D_CAR);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int STORE_DEPTH = 4;
  localparam int STORE_PTR_W = $clog2(STORE_DEPTH);

  // Detector queue, D_CAR zeros after reset
  logic signed [PD_W-1:0] queue_u_r[QUEUE_DEPTH];
  logic signed [CAR_FD_W-1:0] queue_f_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W:0] queue_fill_r;
  logic signed [PD_W-1:0] pd_hold;
  logic signed [CAR_PE_W-1:0] fd_pe;
  logic signed [CAR_FD_W-1:0] fd_f;
  logic signed [PD_W-1:0] push_u;
  logic signed [CAR_FD_W-1:0] push_f;

  // A quiet symbol leaves a zero entry in either mode
  always_comb begin
    push_u = i_push_mode ? PD_W'(fd_pe) : pd_hold;
    push_f = i_push_mode ? fd_f : '0;
    if (i_push_quiet) begin
      push_u = '0;
      push_f = '0;
    end
  end

  always_ff @(posedge i_clk_queue) begin
    if (!i_rst_n) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        queue_u_r[e] <= '0;
        queue_f_r[e] <= '0;
      end
      queue_rd_r   <= '0;
      queue_wr_r   <= QUEUE_PTR_W'(D_CAR);
      queue_fill_r <= (QUEUE_PTR_W + 1)'(D_CAR);
    end else begin
      if (i_push) begin
        queue_u_r[queue_wr_r] <= push_u;
        queue_f_r[queue_wr_r] <= push_f;
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (i_pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_fill_r <= queue_fill_r + (QUEUE_PTR_W + 1)'(i_push) - (QUEUE_PTR_W + 1)'(i_pop);
    end
  end

  // Stage 0: pop
  logic signed [PD_W-1:0] head_u_r1;
  logic signed [CAR_FD_W-1:0] head_f_r1;

  always_ff @(posedge i_clk_rot[1]) begin
    head_u_r1 <= queue_u_r[queue_rd_r];
    head_f_r1 <= queue_f_r[queue_rd_r];
  end

  // Stage 1: gain multiply and shift, with the gains of the symbol registered in stage 0, and the
  // entry zeroed if the loop is open or the entry dropped
  logic signed [GAIN_W-1:0] prop_gain_1;
  logic signed [GAIN_W-1:0] integ_gain_1;
  logic signed [FGAIN_W-1:0] freq_gain_1;
  logic [PHASE_W-1:0] prop_1;
  logic signed [INC_W-1:0] inc_1;
  logic signed [FINC_W-1:0] finc_1;
  logic [PHASE_W-1:0] prop_r2;
  logic signed [INC_W-1:0] inc_r2;
  logic signed [FINC_W-1:0] finc_r2;
  logic reload_r2;
  logic load_r2;

  assign prop_gain_1 = GAIN_W'(head_u_r1) * $signed({1'b0, i_kp.mant});
  assign integ_gain_1 = GAIN_W'(head_u_r1) * $signed({1'b0, i_ki.mant});
  assign freq_gain_1 = FGAIN_W'(head_f_r1) * $signed({1'b0, i_kf.mant});
  assign prop_1 = PHASE_W'(prop_gain_1 >>> i_kp.shift);
  assign inc_1 = $signed({integ_gain_1, FRAC_W'(0)}) >>> i_ki.shift;
  assign finc_1 = $signed({freq_gain_1, FRAC_W'(0)}) >>> i_kf.shift;

  always_ff @(posedge i_clk_rot[2]) begin
    prop_r2 <= i_open ? '0 : prop_1;
    inc_r2 <= i_open ? '0 : inc_1;
    finc_r2 <= i_open ? '0 : finc_1;
    reload_r2 <= i_reload;
    load_r2 <= i_load;
  end

  // Stage 2: integrator with clamp
  logic signed [INTEG_W-1:0] integ_r;
  logic signed [INTEG_W-1:0] base_2;
  logic signed [INC_W+1:0] total_2;
  logic clamp_2;
  logic signed [INTEG_W-1:0] integ_2;
  logic [PHASE_W-1:0] prop_r3;
  logic sat_loop_r3;

  // A reload takes the active copy, which was written two cycles earlier, and a restart keeps the
  // integrator where its keep flag is set
  assign base_2 = (reload_r2 || (i_restart_base && !i_keep)) ? {i_freq_init, FRAC_W'(0)} : integ_r;
  assign total_2 = (INC_W + 2)'(base_2) + (INC_W + 2)'(inc_r2) + (INC_W + 2)'(finc_r2)
      - (load_r2 ? (INC_W + 2)'($signed(
      {i_delta, FRAC_W'(0)}
  )) : '0);

  always_comb begin
    clamp_2 = 1'b1;
    if (total_2 > (INC_W + 2)'(INTEG_MAX)) begin
      integ_2 = INTEG_W'(INTEG_MAX);
    end else if (total_2 < (INC_W + 2)'(INTEG_MIN)) begin
      integ_2 = INTEG_W'(INTEG_MIN);
    end else begin
      integ_2 = INTEG_W'(total_2);
      clamp_2 = 1'b0;
    end
  end

  always_ff @(posedge i_clk_rot[3]) begin
    if (!i_rst_n) begin
      integ_r <= {i_freq_reset, FRAC_W'(0)};
      sat_loop_r3 <= 1'b0;
    end else begin
      integ_r <= integ_2;
      sat_loop_r3 <= clamp_2;
    end
    prop_r3 <= prop_r2;
  end

  // Stage 3: frequency step
  logic [PHASE_W-1:0] step_r4;

  always_ff @(posedge i_clk_rot[4]) begin
    step_r4 <= PHASE_W'(integ_r >>> FRAC_W) + prop_r3;
  end

  // Stage 4: phase accumulator
  logic [PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk_rot[5]) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= (i_restart_phase ? '0 : phase_r) + step_r4;
    end
  end

  // Rotator
  logic [2*SMP_W-1:0] energy;
  logic signed [CAR_TRIG_W-1:0] trig_direct;
  logic signed [CAR_TRIG_W-1:0] trig_mirror;
  logic swap;
  cplx_t z;

  hd_carrier_rot u_rot (
      .i_clk_take    (i_clk_rot[1]),
      .i_clk_hold    (i_clk_rot[5]),
      .i_clk_direct  (i_clk_rot[6]),
      .i_clk_mirror  (i_clk_rot[7]),
      .i_clk_keep    (i_clk_rot[9]),
      .i_clk_out     (i_clk_rot[10]),
      .i_clk_first   (i_clk_rot_first),
      .i_clk_second  (i_clk_rot_second),
      .i_clk_energy  (i_clk_fd[CAR_FD_EN]),
      .i_cycle_direct(i_rot_direct),
      .i_cycle_mirror(i_rot_mirror),
      .i_y           (i_y),
      .i_index       (phase_r[PHASE_W-1:PHASE_W-12]),
      .o_z           (z),
      .o_sat         (o_sat_rot),
      .o_energy      (energy),
      .o_trig_direct (trig_direct),
      .o_trig_mirror (trig_mirror),
      .o_swap        (swap)
  );

  assign o_z = z;

  // Frequency detector
  hd_carrier_fd #(
      .PUSH_STAGE(PUSH_STAGE)
  ) u_fd (
      .i_rst_n           (i_rst_n),
      .i_clk_fd          (i_clk_fd),
      .i_clk_scale_first (i_clk_scale_first),
      .i_clk_scale_second(i_clk_scale_second),
      .i_clk_ref_first   (i_clk_ref_first),
      .i_clk_ref_second  (i_clk_ref_second),
      .i_clk_cross_first (i_clk_cross_first),
      .i_clk_cross_second(i_clk_cross_second),
      .i_clk_age         (i_clk_age),
      .i_scale_second    (i_scale_second),
      .i_ref_second      (i_ref_second),
      .i_cross_second    (i_cross_second),
      .i_energy          (energy),
      .i_z               (z),
      .i_order           (i_fd_order),
      .i_ring_width      (i_fd_ring_width),
      .i_span            (i_fd_span),
      .i_mode            (i_fd_mode_age),
      .i_restart         (i_fd_restart_age),
      .o_pe              (fd_pe),
      .o_fd              (fd_f),
      .o_sat             (o_sat_fd)
  );

  // Rotation store for the error path
  logic signed [CAR_TRIG_W-1:0] store_direct_r[STORE_DEPTH];
  logic signed [CAR_TRIG_W-1:0] store_mirror_r[STORE_DEPTH];
  logic [STORE_DEPTH-1:0] store_swap_r;
  logic [STORE_PTR_W-1:0] store_rd_r;
  logic [STORE_PTR_W-1:0] store_src_r;
  logic [STORE_PTR_W-1:0] store_wr_r;
  logic [STORE_PTR_W:0] store_fill_r;

  always_ff @(posedge i_clk_store) begin
    if (!i_rst_n) begin
      store_rd_r   <= '0;
      store_src_r  <= '0;
      store_wr_r   <= '0;
      store_fill_r <= '0;
    end else begin
      if (i_store_push) begin
        store_direct_r[store_wr_r] <= trig_direct;
        store_mirror_r[store_wr_r] <= trig_mirror;
        store_swap_r[store_wr_r] <= swap;
        store_wr_r <= store_wr_r + 1'b1;
      end
      if (i_store_pop) begin
        store_rd_r <= store_rd_r + 1'b1;
      end
      if (i_src_pop) begin
        store_src_r <= store_src_r + 1'b1;
      end
      store_fill_r <= store_fill_r + (STORE_PTR_W + 1)'(i_store_push)
          - (STORE_PTR_W + 1)'(i_store_pop);
    end
  end

  // Derotated error and DD detector
  hd_carrier_err u_err (
      .i_rst_n            (i_rst_n),
      .i_clk_take         (i_clk_dec[1]),
      .i_clk_direct       (i_clk_dec[3]),
      .i_clk_sum          (i_clk_dec[4]),
      .i_clk_hold         (i_clk_dec[5]),
      .i_clk_first        (i_clk_err_first),
      .i_clk_second       (i_clk_err_second),
      .i_clk_index_first  (i_clk_index_first),
      .i_clk_index_second (i_clk_index_second),
      .i_clk_weight_first (i_clk_dec[6]),
      .i_clk_weight_second(i_clk_dec[7]),
      .i_cycle_mirror     (i_err_mirror),
      .i_cycle_detect     (i_err_detect),
      .i_order            (i_dd_order),
      .i_weight_en        (i_dd_weight),
      .i_dec              (i_dec),
      .i_dec_err          (i_dec_err),
      .i_trig_direct      (store_direct_r[store_rd_r]),
      .i_trig_mirror      (store_mirror_r[store_rd_r]),
      .i_swap             (store_swap_r[store_rd_r]),
      .o_err              (o_err),
      .o_sat              (o_sat_err),
      .o_pd               (pd_hold)
  );

  // Section output turned back by the phase of its symbol
  // The section output of a symbol comes five cycles before its decision, while the error path may
  // still hold the symbol before, so it reads the store through a pointer of its own.
  hd_carrier_derot u_derot (
      .i_clk_take   (i_clk_src[1]),
      .i_clk_first  (i_clk_src[2]),
      .i_clk_second (i_clk_src[3]),
      .i_clk_sum    (i_clk_src[4]),
      .i_z          (i_dfe_z),
      .i_trig_direct(store_direct_r[store_src_r]),
      .i_trig_mirror(store_mirror_r[store_src_r]),
      .i_swap       (store_swap_r[store_src_r]),
      .o_y          (o_z_back)
  );

  // The rotator takes the energy clock, and the error path has no stage 2 register
  logic unused_clocks;

  assign unused_clocks = ^{i_clk_dec[2], i_clk_rot[8], i_clk_rot[4:2]};

  assign o_sat_loop = sat_loop_r3;
  assign o_freq = integ_r[INTEG_W-1:FRAC_W];
  assign o_phase = phase_r[PHASE_W-1:PHASE_W-16];

`ifndef SYNTHESIS
  // Queue never over- or underflows and keeps the loop delay
  assert property (@(posedge i_clk_queue) disable iff (!i_rst_n) i_pop |-> queue_fill_r != '0)
  else $error("hd_carrier_loop: delay queue underflow");

  assert property (@(posedge i_clk_queue) disable iff (!i_rst_n)
    (i_push && !i_pop) |-> queue_fill_r < (QUEUE_PTR_W + 1)'(D_CAR))
  else $error("hd_carrier_loop: delay queue overflow");

  assert property (@(posedge i_clk_queue) disable iff (!i_rst_n)
    queue_fill_r <= (QUEUE_PTR_W + 1)'(D_CAR))
  else $error("hd_carrier_loop: delay queue above the loop delay");

  // Number pushes and pops, the zeros after reset having numbers 0 to D_CAR - 1
  logic [7:0] push_number_r;
  logic [7:0] pop_number_r;
  logic [7:0] queue_number_r[QUEUE_DEPTH];

  always_ff @(posedge i_clk_queue) begin
    if (!i_rst_n) begin
      push_number_r <= 8'(D_CAR);
      pop_number_r  <= '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        queue_number_r[e] <= 8'(e);
      end
    end else begin
      if (i_push) begin
        queue_number_r[queue_wr_r] <= push_number_r;
        push_number_r <= push_number_r + 1'b1;
      end
      if (i_pop) begin
        pop_number_r <= pop_number_r + 1'b1;
      end
    end
  end

  // Count weighted DD detector outputs
  logic [7:0] hold_number_r;

  always_ff @(posedge i_clk_dec[DEC_STAGES]) begin
    if (!i_rst_n) begin
      hold_number_r <= '0;
    end else begin
      hold_number_r <= hold_number_r + 1'b1;
    end
  end

  // The held DD output is pushed by the symbol that made it
  assert property (@(posedge i_clk_queue) disable iff (!i_rst_n)
    i_push |-> hold_number_r == push_number_r - 8'(D_CAR) + 8'd1)
  else $error("hd_carrier_loop: DD detector output not from the pushed symbol");

  // The entry popped by a symbol is the one pushed D_CAR symbols before it
  assert property (@(posedge i_clk_queue) disable iff (!i_rst_n)
    i_pop |-> queue_number_r[queue_rd_r] == pop_number_r)
  else $error("hd_carrier_loop: loop delay broken");

  assert property (@(posedge i_clk_store) disable iff (!i_rst_n) i_store_pop |-> store_fill_r != '0)
  else $error("hd_carrier_loop: rotation store underflow");

  // The section output of a symbol reads an entry that is pushed and not yet popped by the error path
  logic [STORE_PTR_W:0] src_fill_r;

  always_ff @(posedge i_clk_store) begin
    if (!i_rst_n) begin
      src_fill_r <= '0;
    end else begin
      src_fill_r <= src_fill_r + (STORE_PTR_W + 1)'(i_store_push) - (STORE_PTR_W + 1)'(i_src_pop);
    end
  end

  assert property (@(posedge i_clk_store) disable iff (!i_rst_n)
    i_src_pop |-> src_fill_r != '0 && src_fill_r <= store_fill_r)
  else $error("hd_carrier_loop: section output without its rotation entry");

  assert property (@(posedge i_clk_store) disable iff (!i_rst_n)
    (i_store_push && !i_store_pop) |-> store_fill_r < (STORE_PTR_W + 1)'(STORE_DEPTH))
  else $error("hd_carrier_loop: rotation store overflow");
`endif

endmodule
