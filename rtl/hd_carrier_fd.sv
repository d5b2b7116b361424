// Carrier ring-based frequency detector of one polarization

module hd_carrier_fd
  import hd_pkg::*;
#(parameter int PUSH_STAGE = CAR_FD_PUSH) (
    input  logic                                i_rst_n,
    input  logic        [ PUSH_STAGE:CAR_FD_EN] i_clk_fd,
    input  logic                                i_clk_scale_first,
    input  logic                                i_clk_scale_second,
    input  logic                                i_clk_ref_first,
    input  logic                                i_clk_ref_second,
    input  logic                                i_clk_cross_first,
    input  logic                                i_clk_cross_second,
    input  logic                                i_clk_age,
    input  logic                                i_scale_second,
    input  logic                                i_ref_second,
    input  logic                                i_cross_second,
    input  logic        [          2*SMP_W-1:0] i_energy,
    input  cplx_t                               i_z,
    input  order_t                              i_order,
    input  logic        [     CAR_RING_W_W-1:0] i_ring_width,
    input  logic        [                  4:0] i_span,
    input  logic                                i_mode,
    input  logic                                i_restart,
    output logic signed [         CAR_PE_W-1:0] o_pe,
    output logic signed [         CAR_FD_W-1:0] o_fd,
    output logic                                o_sat
);

  localparam int SYMBOL_ENERGY_W = 2 * SMP_W;
  localparam int GAIN_W = CAR_RING_GAIN_W + 1;
  localparam int V_W = 14;
  localparam int S_W = 15;
  localparam int W_W = 17;
  localparam int RECIP_W = 14;
  localparam int CROSS_W = 2 * W_W;
  localparam int RAW_W = CROSS_W + 1 - 8;
  localparam int AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_NONE = AGE_W'(CAR_FD_AGE_NONE);
  localparam longint FD_MAX = (64'sd1 <<< (CAR_FD_W - 1)) - 64'sd1;
  localparam longint FD_MIN = -(64'sd1 <<< (CAR_FD_W - 1));

  // The energy register of the rotator takes the first clock
  logic unused_clocks;

  assign unused_clocks = i_clk_fd[CAR_FD_EN];

  // Cycle 7: ring selection
  logic [CAR_NRING-1:0] ring_hit_7;
  logic [CAR_RING_GAIN_W-1:0] gain_7;
  logic [CAR_RING_GAIN_W-1:0] gain_r8;
  logic [CAR_RING_GAIN_W-1:0] gain_r9;
  logic [CAR_RING_GAIN_W-1:0] gain_r10;
  logic hit_r8;
  logic hit_r9;
  logic hit_r10;

  always_comb begin
    gain_7 = '0;
    for (int j = 0; j < CAR_NRING; j++) begin
      logic signed [SYMBOL_ENERGY_W+1:0] distance;
      distance = $signed({2'b00, i_energy}) - (SYMBOL_ENERGY_W + 2)'(car_ring_energy(i_order, 3'(j)));
      ring_hit_7[j] = car_ring_level(i_order, 3'(j)) != 0 && distance <= $signed(
          (SYMBOL_ENERGY_W + 2)'(i_ring_width)) && distance >= -$signed((SYMBOL_ENERGY_W + 2)'(i_ring_width));
      if (ring_hit_7[j]) begin
        gain_7 = CAR_RING_GAIN_W'(car_ring_gain(i_order, 3'(j)));
      end
    end
  end

  // Hold the gain until the rotated symbol arrives
  always_ff @(posedge i_clk_fd[8]) begin
    gain_r8 <= gain_7;
    hit_r8  <= |ring_hit_7;
  end

  always_ff @(posedge i_clk_fd[9]) begin
    gain_r9 <= gain_r8;
    hit_r9  <= hit_r8;
  end

  always_ff @(posedge i_clk_fd[10]) begin
    gain_r10 <= gain_r9;
    hit_r10  <= hit_r9;
  end

  // Cycles 10 and 11: scale to the ring, one part per cycle
  logic signed [SMP_W-1:0] scale_part;
  logic signed [SMP_W+GAIN_W-1:0] scaled_prod;
  logic signed [SMP_W+GAIN_W-1:0] scaled_re_prod_r13;
  logic signed [V_W-1:0] v_re_13;
  logic signed [V_W-1:0] v_im_13;

  assign scale_part = i_scale_second ? i_z.im : i_z.re;

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (GAIN_W),
      .LO_W(8),
      .RND (1 << 8)
  ) u_mul_scale (
      .i_clk_first (i_clk_scale_first),
      .i_clk_second(i_clk_scale_second),
      .i_a         (scale_part),
      .i_b         ($signed({1'b0, gain_r10})),
      .o_p         (scaled_prod)
  );

  always_ff @(posedge i_clk_fd[13]) scaled_re_prod_r13 <= scaled_prod;

  assign v_re_13 = V_W'(scaled_re_prod_r13 >>> 9);
  assign v_im_13 = V_W'(scaled_prod >>> 9);

  // Cycles 13 and 14: square
  logic signed [2*(V_W+1)-1:0] s_re_prod_r15;
  logic signed [2*V_W-1:0] s_im_prod_r15;
  logic signed [S_W-1:0] s_re_15;
  logic signed [S_W-1:0] s_im_15;

  hd_carrier_mul #(
      .A_W (V_W + 1),
      .B_W (V_W + 1),
      .LO_W(8),
      .RND (1 << 11)
  ) u_mul_s_re (
      .i_clk_first (i_clk_fd[14]),
      .i_clk_second(i_clk_fd[15]),
      .i_a         ((V_W + 1)'(v_re_13) + (V_W + 1)'(v_im_13)),
      .i_b         ((V_W + 1)'(v_re_13) - (V_W + 1)'(v_im_13)),
      .o_p         (s_re_prod_r15)
  );

  hd_carrier_mul #(
      .A_W (V_W),
      .B_W (V_W),
      .LO_W(7),
      .RND (1 << 10)
  ) u_mul_s_im (
      .i_clk_first (i_clk_fd[14]),
      .i_clk_second(i_clk_fd[15]),
      .i_a         (v_re_13),
      .i_b         (v_im_13),
      .o_p         (s_im_prod_r15)
  );

  assign s_re_15 = S_W'(s_re_prod_r15 >>> 12);
  assign s_im_15 = S_W'(s_im_prod_r15 >>> 11);

  // Cycles 15 and 16: fourth power
  logic signed [2*(S_W+1)-1:0] w_re_prod_r17;
  logic signed [2*S_W-1:0] w_im_prod_r17;
  logic signed [W_W-1:0] w_re_17;
  logic signed [W_W-1:0] w_im_17;

  hd_carrier_mul #(
      .A_W (S_W + 1),
      .B_W (S_W + 1),
      .LO_W(8),
      .RND (1 << 11)
  ) u_mul_w_re (
      .i_clk_first (i_clk_fd[16]),
      .i_clk_second(i_clk_fd[17]),
      .i_a         ((S_W + 1)'(s_re_15) + (S_W + 1)'(s_im_15)),
      .i_b         ((S_W + 1)'(s_re_15) - (S_W + 1)'(s_im_15)),
      .o_p         (w_re_prod_r17)
  );

  hd_carrier_mul #(
      .A_W (S_W),
      .B_W (S_W),
      .LO_W(8),
      .RND (1 << 10)
  ) u_mul_w_im (
      .i_clk_first (i_clk_fd[16]),
      .i_clk_second(i_clk_fd[17]),
      .i_a         (s_re_15),
      .i_b         (s_im_15),
      .o_p         (w_im_prod_r17)
  );

  assign w_re_17 = W_W'(w_re_prod_r17 >>> 12);
  assign w_im_17 = W_W'(w_im_prod_r17 >>> 11);

  // Qualifying flag to the pair decision and the reference update
  logic hit_r11;
  logic hit_r12;
  logic hit_r13;
  logic hit_r14;
  logic hit_r15;
  logic hit_r16;
  logic hit_r17;

  always_ff @(posedge i_clk_fd[11]) hit_r11 <= hit_r10;
  always_ff @(posedge i_clk_fd[12]) hit_r12 <= hit_r11;
  always_ff @(posedge i_clk_fd[13]) hit_r13 <= hit_r12;
  always_ff @(posedge i_clk_fd[14]) hit_r14 <= hit_r13;
  always_ff @(posedge i_clk_fd[15]) hit_r15 <= hit_r14;
  always_ff @(posedge i_clk_fd[16]) hit_r16 <= hit_r15;
  always_ff @(posedge i_clk_fd[17]) hit_r17 <= hit_r16;

  // Cycle 14: age of the reference and pair decision
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] age_14;
  logic [AGE_W-1:0] age_r15;
  logic hit_14;
  logic pair_14;

  assign hit_14  = i_mode & hit_r14;
  assign age_14  = i_restart ? AGE_NONE : age_r;
  assign pair_14 = hit_14 && age_14 <= i_span;

  // Every symbol ages the reference, and a symbol in DD mode drops it
  always_ff @(posedge i_clk_age) begin
    if (!i_rst_n) begin
      age_r <= AGE_NONE;
    end else if (!i_mode) begin
      age_r <= AGE_NONE;
    end else if (hit_14) begin
      age_r <= AGE_W'(1);
    end else if (age_14 != AGE_NONE) begin
      age_r <= age_14 + 1'b1;
    end else begin
      age_r <= AGE_NONE;
    end
  end

  always_ff @(posedge i_clk_fd[15]) age_r15 <= age_14;

  // Cycles 14 and 15: reference divided by its age, one part per cycle
  logic signed [W_W-1:0] ref_re_r;
  logic signed [W_W-1:0] ref_im_r;
  logic signed [W_W-1:0] ref_part;
  logic [RECIP_W-1:0] recip;
  logic signed [W_W+RECIP_W-1:0] b_prod;
  logic signed [W_W+RECIP_W-1:0] b_re_prod_r17;
  logic signed [W_W-1:0] b_re_17;
  logic signed [W_W-1:0] b_im_17;

  assign ref_part = i_ref_second ? ref_im_r : ref_re_r;
  assign recip = RECIP_W'(car_fd_recip(i_ref_second ? age_r15 : age_14));

  hd_carrier_mul #(
      .A_W (W_W),
      .B_W (RECIP_W),
      .LO_W(7),
      .RND (1 << 11)
  ) u_mul_b (
      .i_clk_first (i_clk_ref_first),
      .i_clk_second(i_clk_ref_second),
      .i_a         (ref_part),
      .i_b         ($signed(recip)),
      .o_p         (b_prod)
  );

  always_ff @(posedge i_clk_fd[17]) b_re_prod_r17 <= b_prod;

  assign b_re_17 = W_W'(b_re_prod_r17 >>> 12);
  assign b_im_17 = W_W'(b_prod >>> 12);

  // Keep a qualifying symbol as the next reference
  always_ff @(posedge i_clk_fd[18]) begin
    if (hit_r17) begin
      ref_re_r <= w_re_17;
      ref_im_r <= w_im_17;
    end
  end

  // Cycles 17 and 18: cross product, one term per cycle
  logic signed [W_W-1:0] cross_a;
  logic signed [W_W-1:0] cross_b;
  logic signed [CROSS_W-1:0] cross_prod;
  logic signed [CROSS_W-1:0] cross_first_r20;

  assign cross_a = i_cross_second ? w_im_17 : w_re_17;
  assign cross_b = i_cross_second ? b_re_17 : b_im_17;

  hd_carrier_mul #(
      .A_W (W_W),
      .B_W (W_W),
      .LO_W(8)
  ) u_mul_cross (
      .i_clk_first (i_clk_cross_first),
      .i_clk_second(i_clk_cross_second),
      .i_a         (cross_a),
      .i_b         (cross_b),
      .o_p         (cross_prod)
  );

  always_ff @(posedge i_clk_fd[20]) cross_first_r20 <= cross_prod;

  // Cycle 20: difference with rounding
  logic signed [CROSS_W:0] cross_r21;

  always_ff @(posedge i_clk_fd[21]) begin
    cross_r21 <= (CROSS_W + 1)'(cross_first_r20) - (CROSS_W + 1)'(cross_prod) + (CROSS_W + 1)'(1 << 7);
  end

  // Cycle 21: clamp
  logic signed [RAW_W-1:0] raw_21;
  logic clamp_21;
  logic signed [CAR_FD_W-1:0] clamped_21;
  logic signed [CAR_FD_W-1:0] fd_r22;
  logic sat_r22;

  assign raw_21 = RAW_W'(cross_r21 >>> 8);

  always_comb begin
    clamp_21 = 1'b1;
    if (raw_21 > RAW_W'(FD_MAX)) begin
      clamped_21 = CAR_FD_W'(FD_MAX);
    end else if (raw_21 < RAW_W'(FD_MIN)) begin
      clamped_21 = CAR_FD_W'(FD_MIN);
    end else begin
      clamped_21 = CAR_FD_W'(raw_21);
      clamp_21   = 1'b0;
    end
  end

  // Pair flag and phase error to the push
  logic [21:15] pair_r;
  logic signed [CAR_PE_W-1:0] pe_r18;
  logic signed [CAR_PE_W-1:0] pe_r19;
  logic signed [CAR_PE_W-1:0] pe_r20;
  logic signed [CAR_PE_W-1:0] pe_r21;
  logic signed [CAR_PE_W-1:0] pe_r22;

  always_ff @(posedge i_clk_fd[15]) pair_r[15] <= pair_14;

  for (genvar s = 16; s <= 21; s++) begin : g_pair
    always_ff @(posedge i_clk_fd[s]) pair_r[s] <= pair_r[s-1];
  end

  always_ff @(posedge i_clk_fd[18]) pe_r18 <= CAR_PE_W'(w_im_17) <<< 2;
  always_ff @(posedge i_clk_fd[19]) pe_r19 <= pe_r18;
  always_ff @(posedge i_clk_fd[20]) pe_r20 <= pe_r19;
  always_ff @(posedge i_clk_fd[21]) pe_r21 <= pe_r20;

  always_ff @(posedge i_clk_fd[22]) begin
    fd_r22  <= pair_r[21] ? clamped_21 : '0;
    sat_r22 <= pair_r[21] & clamp_21;
    pe_r22  <= pe_r21;
  end

  // Carry the result to the push, which can wait for the DD detector behind a later section
  typedef struct packed {
    logic signed [CAR_PE_W-1:0] pe;
    logic signed [CAR_FD_W-1:0] fd;
    logic sat;
  } result_t;

  result_t [PUSH_STAGE:CAR_FD_PUSH] result;

  assign result[CAR_FD_PUSH] = '{pe: pe_r22, fd: fd_r22, sat: sat_r22};

  for (genvar s = CAR_FD_PUSH + 1; s <= PUSH_STAGE; s++) begin : g_push
    result_t result_r;

    always_ff @(posedge i_clk_fd[s]) result_r <= result[s-1];

    assign result[s] = result_r;
  end

  assign o_pe  = result[PUSH_STAGE].pe;
  assign o_fd  = result[PUSH_STAGE].fd;
  assign o_sat = result[PUSH_STAGE].sat;

`ifndef SYNTHESIS
  logic signed [SMP_W+GAIN_W-1:0] v_re_full_13;
  logic signed [SMP_W+GAIN_W-1:0] v_im_full_13;

  assign v_re_full_13 = scaled_re_prod_r13 >>> 9;
  assign v_im_full_13 = scaled_prod >>> 9;

  // The ring bound keeps v, s and w within their widths
  assert property (@(posedge i_clk_fd[14]) disable iff (!i_rst_n)
    hit_r13 |-> (v_re_full_13 == (SMP_W + GAIN_W)'(v_re_13)
                 && v_im_full_13 == (SMP_W + GAIN_W)'(v_im_13)))
  else $error("hd_carrier_fd: scaled symbol outside %0d bits", V_W);

  assert property (@(posedge i_clk_fd[16]) disable iff (!i_rst_n)
    hit_r15 |-> ((s_re_prod_r15 >>> 12) == (2 * (V_W + 1))'(s_re_15)
                 && (s_im_prod_r15 >>> 11) == (2 * V_W)'(s_im_15)))
  else $error("hd_carrier_fd: square outside %0d bits", S_W);

  assert property (@(posedge i_clk_fd[18]) disable iff (!i_rst_n)
    hit_r17 |-> ((w_re_prod_r17 >>> 12) == (2 * (S_W + 1))'(w_re_17)
                 && (w_im_prod_r17 >>> 11) == (2 * S_W)'(w_im_17)))
  else $error("hd_carrier_fd: fourth power outside %0d bits", W_W);

  // A symbol without a ring leaves no phase error
  assert property (@(posedge i_clk_fd[18]) disable iff (!i_rst_n) !hit_r17 |-> w_im_17 == '0)
  else $error("hd_carrier_fd: phase error without a ring");

  // The age never reaches zero and a pair never spans more than the table
  assert property (@(posedge i_clk_age) disable iff (!i_rst_n) age_r != '0)
  else $error("hd_carrier_fd: reference age zero");

  assert property (@(posedge i_clk_age) disable iff (!i_rst_n)
    pair_14 |-> (age_14 >= AGE_W'(1) && age_14 <= AGE_W'(CAR_FD_SPAN_MAX)))
  else $error("hd_carrier_fd: pair outside the reciprocal table");
`endif

endmodule
