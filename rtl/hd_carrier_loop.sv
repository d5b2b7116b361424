// Carrier loop of one polarization

module hd_carrier_loop
  import hd_pkg::*;
#(
    parameter int ROT_STAGES = 10,
    parameter int DEC_STAGES = 3
) (
    input  logic                                i_rst_n,
    input  logic        [         ROT_STAGES:1] i_clk_rot,
    input  logic        [         DEC_STAGES:1] i_clk_dec,
    input  logic        [CAR_FD_PUSH:CAR_FD_EN] i_clk_fd,
    input  logic                                i_clk_age,
    input  logic                                i_clk_queue,
    input  logic                                i_clk_store,
    input  logic                                i_pop,
    input  logic                                i_push,
    input  logic                                i_store_push,
    input  logic                                i_store_pop,
    input  logic                                i_reload,
    input  logic                                i_drop,
    input  logic                                i_restart_base,
    input  logic                                i_restart_phase,
    input  logic                                i_loop_on,
    input  step_t                               i_kp,
    input  step_t                               i_ki,
    input  step_t                               i_kf,
    input  logic signed [                 23:0] i_freq_init,
    input  logic signed [                 23:0] i_freq_reset,
    input  order_t                              i_fd_order,
    input  logic        [     CAR_RING_W_W-1:0] i_fd_ring_width,
    input  logic        [                  4:0] i_fd_span,
    input  logic                                i_fd_mode_age,
    input  logic                                i_fd_restart_age,
    input  logic                                i_push_mode,
    input  cplx_t                               i_y,
    input  cplx_t                               i_dec,
    input  cplx_t                               i_dec_err,
    output cplx_t                               o_z,
    output logic                                o_sat_rot,
    output logic                                o_sat_loop,
    output cplx_t                               o_err,
    output logic                                o_sat_err,
    output logic                                o_sat_fd,
    output logic        [                 23:0] o_freq,
    output logic        [                 15:0] o_phase
);

  localparam int PD_W = 24;
  localparam int PD_SHIFT = 6;
  localparam int GAIN_W = PD_W + 5;
  localparam int FRAC_W = 8;
  localparam int INC_W = GAIN_W + FRAC_W;
  localparam int FGAIN_W = CAR_FD_W + 5;
  localparam int FINC_W = FGAIN_W + FRAC_W;
  localparam int INTEG_W = 32;
  localparam int PHASE_W = 24;
  localparam int TABLE_W = 16;
  localparam int TRIG_W = TABLE_W + 1;
  localparam int INDEX_W = 12;
  localparam int ADDR_W = INDEX_W - 2;
  localparam int ROT_W = SMP_W + TRIG_W;
  localparam int DEC_W = 13;
  localparam int CROSS_W = SMP_W + DEC_W;
  localparam longint INTEG_MAX = (64'sd1 <<< (INTEG_W - 1)) - 64'sd1;
  localparam longint INTEG_MIN = -(64'sd1 <<< (INTEG_W - 1));
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int STORE_DEPTH = 4;
  localparam int STORE_PTR_W = $clog2(STORE_DEPTH);

  function automatic smp_t round_sat(input logic signed [ROT_W:0] sum);
    logic signed [ROT_W:0] shifted;
    shifted = (sum + (ROT_W + 1)'(1 << (TABLE_W - 1))) >>> TABLE_W;
    if (shifted > (ROT_W + 1)'(32767)) begin
      return smp_t'(32767);
    end else if (shifted < -(ROT_W + 1)'(32768)) begin
      return smp_t'(-32768);
    end
    return smp_t'(shifted);
  endfunction

  function automatic logic round_clamps(input logic signed [ROT_W:0] sum);
    logic signed [ROT_W:0] shifted;
    shifted = (sum + (ROT_W + 1)'(1 << (TABLE_W - 1))) >>> TABLE_W;
    return (shifted > (ROT_W + 1)'(32767)) || (shifted < -(ROT_W + 1)'(32768));
  endfunction

  // Detector queue, six zeros after reset
  logic signed [PD_W-1:0] queue_u_r[QUEUE_DEPTH];
  logic signed [CAR_FD_W-1:0] queue_f_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W:0] queue_fill_r;
  logic signed [PD_W-1:0] pd_hold_r;
  logic signed [CAR_PE_W-1:0] fd_pe;
  logic signed [CAR_FD_W-1:0] fd_f;
  logic signed [PD_W-1:0] push_u;
  logic signed [CAR_FD_W-1:0] push_f;

  assign push_u = i_push_mode ? PD_W'(fd_pe) : pd_hold_r;
  assign push_f = i_push_mode ? fd_f : '0;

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

  // Stage 0: pop and gain multiply
  logic signed [PD_W-1:0] head_u_0;
  logic signed [CAR_FD_W-1:0] head_f_0;
  logic signed [GAIN_W-1:0] prop_gain_r1;
  logic signed [GAIN_W-1:0] integ_gain_r1;
  logic signed [FGAIN_W-1:0] freq_gain_r1;
  logic [4:0] kp_shift_r1;
  logic [4:0] ki_shift_r1;
  logic [4:0] kf_shift_r1;
  logic reload_r1;
  cplx_t y_r1;

  assign head_u_0 = (i_loop_on && !i_drop) ? queue_u_r[queue_rd_r] : '0;
  assign head_f_0 = (i_loop_on && !i_drop) ? queue_f_r[queue_rd_r] : '0;

  always_ff @(posedge i_clk_rot[1]) begin
    prop_gain_r1 <= GAIN_W'(head_u_0) * $signed({1'b0, i_kp.mant});
    integ_gain_r1 <= GAIN_W'(head_u_0) * $signed({1'b0, i_ki.mant});
    freq_gain_r1 <= FGAIN_W'(head_f_0) * $signed({1'b0, i_kf.mant});
    kp_shift_r1 <= i_kp.shift;
    ki_shift_r1 <= i_ki.shift;
    kf_shift_r1 <= i_kf.shift;
    reload_r1 <= i_reload;
    y_r1 <= i_y;
  end

  // Stage 1: gain shifts
  logic [PHASE_W-1:0] prop_r2;
  logic signed [INC_W-1:0] inc_r2;
  logic signed [FINC_W-1:0] finc_r2;
  logic reload_r2;
  cplx_t y_r2;

  always_ff @(posedge i_clk_rot[2]) begin
    prop_r2 <= PHASE_W'(prop_gain_r1 >>> kp_shift_r1);
    inc_r2 <= $signed({integ_gain_r1, FRAC_W'(0)}) >>> ki_shift_r1;
    finc_r2 <= $signed({freq_gain_r1, FRAC_W'(0)}) >>> kf_shift_r1;
    reload_r2 <= reload_r1;
    y_r2 <= y_r1;
  end

  // Stage 2: integrator with clamp
  logic signed [INTEG_W-1:0] integ_r;
  logic signed [INTEG_W-1:0] base_2;
  logic signed [INC_W+1:0] total_2;
  logic clamp_2;
  logic signed [INTEG_W-1:0] integ_2;
  logic [PHASE_W-1:0] prop_r3;
  logic sat_loop_r3;
  cplx_t y_r3;

  // A reload takes the active copy, which was written two cycles earlier
  assign base_2  = (reload_r2 || i_restart_base) ? {i_freq_init, FRAC_W'(0)} : integ_r;
  assign total_2 = (INC_W + 2)'(base_2) + (INC_W + 2)'(inc_r2) + (INC_W + 2)'(finc_r2);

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
    y_r3 <= y_r2;
  end

  // Stage 3: frequency step
  logic [PHASE_W-1:0] step_r4;
  cplx_t y_r4;

  always_ff @(posedge i_clk_rot[4]) begin
    step_r4 <= PHASE_W'(integ_r >>> FRAC_W) + prop_r3;
    y_r4 <= y_r3;
  end

  // Stage 4: phase accumulator
  logic [PHASE_W-1:0] phase_r;
  cplx_t y_r5;

  always_ff @(posedge i_clk_rot[5]) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= (i_restart_phase ? '0 : phase_r) + step_r4;
    end
    y_r5 <= y_r4;
  end

  // Stage 5: table lookup, direct and mirrored address
  logic [INDEX_W-1:0] index_5;
  logic [TABLE_W-1:0] table_direct_5;
  logic [TABLE_W-1:0] table_mirror_5;
  logic [TABLE_W-1:0] table_direct_r6;
  logic [TABLE_W-1:0] table_mirror_r6;
  logic [1:0] quadrant_r6;
  cplx_t y_r6;

  assign index_5 = phase_r[PHASE_W-1:PHASE_W-INDEX_W];

  hd_sincos_rom u_rom_direct (
      .i_addr(index_5[ADDR_W-1:0]),
      .o_data(table_direct_5)
  );

  hd_sincos_rom u_rom_mirror (
      .i_addr(~index_5[ADDR_W-1:0]),
      .o_data(table_mirror_5)
  );

  always_ff @(posedge i_clk_rot[6]) begin
    table_direct_r6 <= table_direct_5;
    table_mirror_r6 <= table_mirror_5;
    quadrant_r6 <= index_5[INDEX_W-1:ADDR_W];
    y_r6 <= y_r5;
  end

  // Stage 6: quadrant mapping
  logic signed [TRIG_W-1:0] direct_6;
  logic signed [TRIG_W-1:0] mirror_6;
  logic signed [TRIG_W-1:0] cos_6;
  logic signed [TRIG_W-1:0] sin_6;
  logic signed [TRIG_W-1:0] cos_r7;
  logic signed [TRIG_W-1:0] sin_r7;
  cplx_t y_r7;

  assign direct_6 = $signed({1'b0, table_direct_r6});
  assign mirror_6 = $signed({1'b0, table_mirror_r6});

  always_comb begin
    case (quadrant_r6)
      2'd0: begin
        cos_6 = mirror_6;
        sin_6 = direct_6;
      end
      2'd1: begin
        cos_6 = -direct_6;
        sin_6 = mirror_6;
      end
      2'd2: begin
        cos_6 = -mirror_6;
        sin_6 = -direct_6;
      end
      default: begin
        cos_6 = direct_6;
        sin_6 = -mirror_6;
      end
    endcase
  end

  always_ff @(posedge i_clk_rot[7]) begin
    cos_r7 <= cos_6;
    sin_r7 <= sin_6;
    y_r7   <= y_r6;
  end

  // Stages 7 and 8: rotator products
  logic signed [ROT_W-1:0] re_cos_r9;
  logic signed [ROT_W-1:0] im_sin_r9;
  logic signed [ROT_W-1:0] re_sin_r9;
  logic signed [ROT_W-1:0] im_cos_r9;

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_re_cos (
      .i_clk_first (i_clk_rot[8]),
      .i_clk_second(i_clk_rot[9]),
      .i_a         (y_r7.re),
      .i_b         (cos_r7),
      .o_p         (re_cos_r9)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_im_sin (
      .i_clk_first (i_clk_rot[8]),
      .i_clk_second(i_clk_rot[9]),
      .i_a         (y_r7.im),
      .i_b         (sin_r7),
      .o_p         (im_sin_r9)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_re_sin (
      .i_clk_first (i_clk_rot[8]),
      .i_clk_second(i_clk_rot[9]),
      .i_a         (y_r7.re),
      .i_b         (sin_r7),
      .o_p         (re_sin_r9)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_im_cos (
      .i_clk_first (i_clk_rot[8]),
      .i_clk_second(i_clk_rot[9]),
      .i_a         (y_r7.im),
      .i_b         (cos_r7),
      .o_p         (im_cos_r9)
  );

  // Stage 9: sums, rounding and saturation
  logic signed [ROT_W:0] z_re_9;
  logic signed [ROT_W:0] z_im_9;

  assign z_re_9 = (ROT_W + 1)'(re_cos_r9) - (ROT_W + 1)'(im_sin_r9);
  assign z_im_9 = (ROT_W + 1)'(re_sin_r9) + (ROT_W + 1)'(im_cos_r9);

  cplx_t z_r10;
  logic  sat_rot_r10;

  always_ff @(posedge i_clk_rot[10]) begin
    z_r10.re <= round_sat(z_re_9);
    z_r10.im <= round_sat(z_im_9);
    sat_rot_r10 <= round_clamps(z_re_9) || round_clamps(z_im_9);
  end

  assign o_z = z_r10;
  assign o_sat_rot = sat_rot_r10;

  // Frequency detector
  logic sat_fd;

  hd_carrier_fd u_fd (
      .i_rst_n     (i_rst_n),
      .i_clk_fd    (i_clk_fd),
      .i_clk_age   (i_clk_age),
      .i_y         (y_r6),
      .i_z         (z_r10),
      .i_order     (i_fd_order),
      .i_ring_width(i_fd_ring_width),
      .i_span      (i_fd_span),
      .i_mode      (i_fd_mode_age),
      .i_restart   (i_fd_restart_age),
      .o_pe        (fd_pe),
      .o_fd        (fd_f),
      .o_sat       (sat_fd)
  );

  assign o_sat_fd = sat_fd;

  // Rotation store for the error path
  logic signed [TRIG_W-1:0] store_cos_r[STORE_DEPTH];
  logic signed [TRIG_W-1:0] store_sin_r[STORE_DEPTH];
  logic [STORE_PTR_W-1:0] store_rd_r;
  logic [STORE_PTR_W-1:0] store_wr_r;
  logic [STORE_PTR_W:0] store_fill_r;

  always_ff @(posedge i_clk_store) begin
    if (!i_rst_n) begin
      store_rd_r   <= '0;
      store_wr_r   <= '0;
      store_fill_r <= '0;
    end else begin
      if (i_store_push) begin
        store_cos_r[store_wr_r] <= cos_r7;
        store_sin_r[store_wr_r] <= sin_r7;
        store_wr_r <= store_wr_r + 1'b1;
      end
      if (i_store_pop) begin
        store_rd_r <= store_rd_r + 1'b1;
      end
      store_fill_r <= store_fill_r + (STORE_PTR_W + 1)'(i_store_push)
          - (STORE_PTR_W + 1)'(i_store_pop);
    end
  end

  // Phase detector products
  logic signed [CROSS_W-1:0] err_im_dec_re_r2;
  logic signed [CROSS_W-1:0] err_re_dec_im_r2;
  logic signed [  CROSS_W:0] cross_2;

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (DEC_W),
      .LO_W(7)
  ) u_mul_pd_a (
      .i_clk_first (i_clk_dec[1]),
      .i_clk_second(i_clk_dec[2]),
      .i_a         (i_dec_err.im),
      .i_b         (i_dec.re[DEC_W-1:0]),
      .o_p         (err_im_dec_re_r2)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (DEC_W),
      .LO_W(7)
  ) u_mul_pd_b (
      .i_clk_first (i_clk_dec[1]),
      .i_clk_second(i_clk_dec[2]),
      .i_a         (i_dec_err.re),
      .i_b         (i_dec.im[DEC_W-1:0]),
      .o_p         (err_re_dec_im_r2)
  );

  // Round the detector output and hold it for the queue push
  logic signed [PD_W-1:0] pd_2;

  assign cross_2 = (CROSS_W + 1)'(err_re_dec_im_r2) - (CROSS_W + 1)'(err_im_dec_re_r2);
  assign pd_2 = PD_W'((cross_2 + (CROSS_W + 1)'(1 << (PD_SHIFT - 1))) >>> PD_SHIFT);

  always_ff @(posedge i_clk_dec[3]) begin
    pd_hold_r <= pd_2;
  end

  // Derotated error products
  logic signed [TRIG_W-1:0] store_cos_0;
  logic signed [TRIG_W-1:0] store_sin_0;
  logic signed [ ROT_W-1:0] err_re_cos_r2;
  logic signed [ ROT_W-1:0] err_im_sin_r2;
  logic signed [ ROT_W-1:0] err_im_cos_r2;
  logic signed [ ROT_W-1:0] err_re_sin_r2;

  assign store_cos_0 = store_cos_r[store_rd_r];
  assign store_sin_0 = store_sin_r[store_rd_r];

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_err_re_cos (
      .i_clk_first (i_clk_dec[1]),
      .i_clk_second(i_clk_dec[2]),
      .i_a         (i_dec_err.re),
      .i_b         (store_cos_0),
      .o_p         (err_re_cos_r2)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_err_im_sin (
      .i_clk_first (i_clk_dec[1]),
      .i_clk_second(i_clk_dec[2]),
      .i_a         (i_dec_err.im),
      .i_b         (store_sin_0),
      .o_p         (err_im_sin_r2)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_err_im_cos (
      .i_clk_first (i_clk_dec[1]),
      .i_clk_second(i_clk_dec[2]),
      .i_a         (i_dec_err.im),
      .i_b         (store_cos_0),
      .o_p         (err_im_cos_r2)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (TRIG_W),
      .LO_W(8)
  ) u_mul_err_re_sin (
      .i_clk_first (i_clk_dec[1]),
      .i_clk_second(i_clk_dec[2]),
      .i_a         (i_dec_err.re),
      .i_b         (store_sin_0),
      .o_p         (err_re_sin_r2)
  );

  // Derotated error
  logic signed [ROT_W:0] err_re_2;
  logic signed [ROT_W:0] err_im_2;

  assign err_re_2 = (ROT_W + 1)'(err_re_cos_r2) + (ROT_W + 1)'(err_im_sin_r2);
  assign err_im_2 = (ROT_W + 1)'(err_im_cos_r2) - (ROT_W + 1)'(err_re_sin_r2);

  cplx_t err_r3;
  logic  sat_err_r3;

  always_ff @(posedge i_clk_dec[3]) begin
    err_r3.re  <= round_sat(err_re_2);
    err_r3.im  <= round_sat(err_im_2);
    sat_err_r3 <= round_clamps(err_re_2) || round_clamps(err_im_2);
  end

  assign o_err = err_r3;
  assign o_sat_err = sat_err_r3;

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

  // Number pushes and pops, six zeros after reset having numbers 0 to 5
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

  // Count held DD detector outputs
  logic [7:0] hold_number_r;

  always_ff @(posedge i_clk_dec[3]) begin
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

  // The entry popped by a symbol is the one its sixth predecessor pushed
  assert property (@(posedge i_clk_queue) disable iff (!i_rst_n)
    i_pop |-> queue_number_r[queue_rd_r] == pop_number_r)
  else $error("hd_carrier_loop: loop delay broken");

  assert property (@(posedge i_clk_store) disable iff (!i_rst_n) i_store_pop |-> store_fill_r != '0)
  else $error("hd_carrier_loop: rotation store underflow");

  assert property (@(posedge i_clk_store) disable iff (!i_rst_n)
    (i_store_push && !i_store_pop) |-> store_fill_r < (STORE_PTR_W + 1)'(STORE_DEPTH))
  else $error("hd_carrier_loop: rotation store overflow");
`endif

endmodule
