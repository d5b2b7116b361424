// Decision-feedback error and step

module hd_dfe_err
  import hd_pkg::*;
#(
    parameter int QUEUE_W = 3,
    parameter int LEN_W   = 5
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_test_en,
    input  logic                 i_en,
    input  logic                 i_valid,
    input  logic                 i_active,
    input  logic                 i_soft,
    input  order_t               i_order,
    input  step_t                i_step,
    input  logic   [  LEN_W-1:0] i_len,
    input  logic   [QUEUE_W-1:0] i_index,
    input  cplx_t                i_z,
    input  cplx_t                i_dec,
    input  logic   [QUEUE_W-1:0] i_rd_index,
    output logic                 o_rd_active,
    output eps_t                 o_rd_eps,
    output logic                 o_rd_clip,
    output logic   [  LEN_W-1:0] o_rd_len
);

  localparam int STAGES = 5;
  localparam int HALF_W = 8;
  localparam int SQ_PART_W = SMP_W + HALF_W + 1;
  localparam int P_W = 34;
  localparam int Q_W = 23;
  localparam int CMA_PART_W = Q_W + HALF_W + 1;
  localparam int CMA_W = Q_W + SMP_W + 1;
  localparam int T_W = ADAPT_ERR_W + 5;
  localparam int WIDE_W = T_W + ADAPT_EPS_GAIN + 1;
  localparam logic signed [ADAPT_EPS_W-1:0] EPS_MAX = {1'b0, {(ADAPT_EPS_W - 1) {1'b1}}};
  localparam logic signed [ADAPT_EPS_W-1:0] EPS_MIN = {1'b1, {(ADAPT_EPS_W - 1) {1'b0}}};

  typedef logic signed [ADAPT_ERR_W-1:0] err_t;
  typedef logic signed [SQ_PART_W-1:0] square_t;
  typedef logic signed [CMA_PART_W-1:0] cma_part_t;
  typedef logic signed [SMP_W:0] hard_t;
  typedef logic signed [T_W-1:0] scaled_t;

  typedef struct packed {
    logic active;
    logic cma;
    order_t order;
    step_t step;
    logic [LEN_W-1:0] len;
    logic [QUEUE_W-1:0] index;
  } ctrl_t;

  // Control carry, with the fields of an active symbol on a pipe that an inactive one leaves stopped
  typedef struct packed {
    logic active;
    logic [QUEUE_W-1:0] index;
  } base_t;

  typedef struct packed {
    logic cma;
    order_t order;
    step_t step;
    logic [LEN_W-1:0] len;
  } field_t;

  base_t base_in;
  field_t field_in;
  logic [STAGES:1] vld_r;
  logic [STAGES:1] field_vld_r;
  logic [STAGES:1][$bits(base_t)-1:0] base_bits;
  logic [STAGES:1][$bits(field_t)-1:0] field_bits;
  logic [STAGES:1] clk_base;
  logic [STAGES:1] clk_field;
  ctrl_t [STAGES:1] ctrl;

  assign base_in  = '{active: i_active, index: i_index};
  assign field_in = '{cma: i_soft, order: i_order, step: i_step, len: i_len};

  hd_pipe #(
      .WIDTH ($bits(base_t)),
      .STAGES(STAGES)
  ) u_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_valid),
      .i_data   (base_in),
      .o_valid  (vld_r),
      .o_data   (base_bits),
      .o_clk    (clk_base)
  );

  hd_pipe #(
      .WIDTH ($bits(field_t)),
      .STAGES(STAGES)
  ) u_pipe_field (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_valid & i_active),
      .i_data   (field_in),
      .o_valid  (field_vld_r),
      .o_data   (field_bits),
      .o_clk    (clk_field)
  );

  for (genvar s = 1; s <= STAGES; s++) begin : g_ctrl
    base_t  base;
    field_t field;

    assign base = base_t'(base_bits[s]);
    assign field = field_t'(field_bits[s]);
    assign ctrl[s] = '{
            active: base.active,
            cma: field.cma,
            order: field.order,
            step: field.step,
            len: field.len,
            index: base.index
        };
  end

  // Data stage gates, CMA stages only in SOFT mode
  logic [  STAGES:1] clk_data;
  logic [  STAGES:1] clk_cma;
  logic [STAGES-1:0] data_en;
  logic [STAGES-1:0] cma_en;

  assign data_en[0] = i_valid & i_active;
  assign cma_en[0]  = i_valid & i_active & i_soft;

  for (genvar s = 1; s < STAGES; s++) begin : g_en
    assign data_en[s] = vld_r[s] & ctrl[s].active;
    assign cma_en[s]  = vld_r[s] & ctrl[s].active & ctrl[s].cma;
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_gate
    hd_clock_gate u_gate_data (
        .i_clk    (i_clk),
        .i_en     ((i_en & data_en[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_data[s])
    );

    hd_clock_gate u_gate_cma (
        .i_clk    (i_clk),
        .i_en     ((i_en & cma_en[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_cma[s])
    );
  end

  // Square both parts from 8-bit halves
  function automatic logic signed [SQ_PART_W-1:0] square_high(input smp_t value);
    return SQ_PART_W'(value) * SQ_PART_W'($signed(value[SMP_W-1:HALF_W]));
  endfunction

  function automatic logic signed [SQ_PART_W-1:0] square_low(input smp_t value);
    return SQ_PART_W'(value) * SQ_PART_W'($signed({1'b0, value[HALF_W-1:0]}));
  endfunction

  cplx_t z_a_r;
  square_t [3:0] square_a_r;

  always_ff @(posedge clk_data[1]) begin
    z_a_r <= i_z;
  end

  always_ff @(posedge clk_cma[1]) begin
    square_a_r[0] <= square_high(i_z.re);
    square_a_r[1] <= square_low(i_z.re);
    square_a_r[2] <= square_high(i_z.im);
    square_a_r[3] <= square_low(i_z.im);
  end

  // Power less the radius, with the rounding of Q
  cplx_t z_b_r;
  logic signed [P_W-1:0] power_b_r;

  always_ff @(posedge clk_data[2]) begin
    z_b_r <= z_a_r;
  end

  always_ff @(posedge clk_cma[2]) begin
    power_b_r <= (P_W'(square_a_r[0]) <<< HALF_W) + P_W'(square_a_r[1])
        + (P_W'(square_a_r[2]) <<< HALF_W) + P_W'(square_a_r[3])
        - P_W'(CMA_R2[(ctrl[1].order > ORDER_4096) ? ORDER_4096 : ctrl[1].order])
        + P_W'(2 ** (ADAPT_CMA_Q_SHIFT - 1));
  end

  // Multiply z by Q from 8-bit halves of z, and form the decision error
  logic signed [Q_W-1:0] q_c;
  cma_part_t [1:0][1:0] cma_c_r;
  hard_t [1:0] hard_c_r;

  assign q_c = Q_W'(power_b_r >>> ADAPT_CMA_Q_SHIFT);

  // Take each half of z extended to 9 bits at the call
  // The simulator (Verilator 5.052) sign-extends $signed({1'b0, half}) of a whole 8-bit argument
  // in an inlined function, so the zero extension of the low half stays out of the function body.
  function automatic cma_part_t cma_half(input logic signed [HALF_W:0] half,
                                         input logic signed [Q_W-1:0] q);
    return CMA_PART_W'(half) * CMA_PART_W'(q);
  endfunction

  always_ff @(posedge clk_data[3]) begin
    hard_c_r[0] <= (SMP_W + 1)'(z_b_r.re) - (SMP_W + 1)'(i_dec.re);
    hard_c_r[1] <= (SMP_W + 1)'(z_b_r.im) - (SMP_W + 1)'(i_dec.im);
  end

  always_ff @(posedge clk_cma[3]) begin
    cma_c_r[0][0] <= cma_half((HALF_W + 1)'(signed'(z_b_r.re[SMP_W-1:HALF_W])), q_c);
    cma_c_r[0][1] <= cma_half(signed'({1'b0, z_b_r.re[HALF_W-1:0]}), q_c);
    cma_c_r[1][0] <= cma_half((HALF_W + 1)'(signed'(z_b_r.im[SMP_W-1:HALF_W])), q_c);
    cma_c_r[1][1] <= cma_half(signed'({1'b0, z_b_r.im[HALF_W-1:0]}), q_c);
  end

  // Select the error of the mode
  function automatic err_t cma_round(input cma_part_t [1:0] part);
    logic signed [CMA_W-1:0] full;
    full = (CMA_W'(part[0]) <<< HALF_W) + CMA_W'(part[1]) + CMA_W'(2 ** (ADAPT_CMA_SHIFT - 1));
    return ADAPT_ERR_W'(full >>> ADAPT_CMA_SHIFT);
  endfunction

  err_t [1:0] err_d_r;

  always_ff @(posedge clk_data[4]) begin
    for (int a = 0; a < 2; a++) begin
      err_d_r[a] <= ctrl[3].cma ? cma_round(cma_c_r[a]) : ADAPT_ERR_W'(hard_c_r[a]);
    end
  end

  // Apply the mantissa
  scaled_t [1:0] t_e_r;

  always_ff @(posedge clk_data[5]) begin
    for (int a = 0; a < 2; a++) begin
      t_e_r[a] <= T_W'(err_d_r[a]) * $signed({1'b0, ctrl[4].step.mant});
    end
  end

  // Scale by 2^16, round at the shift and saturate
  function automatic logic signed [ADAPT_EPS_W-1:0] scale(
      input logic signed [T_W-1:0] t, input logic [4:0] shift, output logic clip);
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] half;
    half = (shift == '0) ? '0 : WIDE_W'(1) <<< (shift - 5'd1);
    wide = ((WIDE_W'(t) <<< ADAPT_EPS_GAIN) + half) >>> shift;
    clip = (wide > WIDE_W'(EPS_MAX)) || (wide < WIDE_W'(EPS_MIN));
    if (wide > WIDE_W'(EPS_MAX)) begin
      return EPS_MAX;
    end else if (wide < WIDE_W'(EPS_MIN)) begin
      return EPS_MIN;
    end
    return ADAPT_EPS_W'(wide);
  endfunction

  eps_t eps_e;
  logic clip_e;

  always_comb begin
    logic clip_re;
    logic clip_im;
    eps_e.re = scale(t_e_r[0], ctrl[5].step.shift, clip_re);
    eps_e.im = scale(t_e_r[1], ctrl[5].step.shift, clip_im);
    clip_e   = clip_re | clip_im;
  end

  // Queue of one entry per symbol, indexed by the low count bits
  localparam int DEPTH = 1 << QUEUE_W;

  logic [DEPTH-1:0] active_q_r;
  eps_t [DEPTH-1:0] eps_q_r;
  logic [DEPTH-1:0] clip_q_r;
  logic [DEPTH-1:0][LEN_W-1:0] len_q_r;
  logic clk_flag;
  logic clk_entry;

  hd_clock_gate u_gate_flag (
      .i_clk    (i_clk),
      .i_en     ((i_en & vld_r[STAGES]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_flag)
  );

  hd_clock_gate u_gate_entry (
      .i_clk    (i_clk),
      .i_en     (i_en & vld_r[STAGES] & ctrl[STAGES].active),
      .i_test_en(i_test_en),
      .o_clk    (clk_entry)
  );

  always_ff @(posedge clk_flag) begin
    if (!i_rst_n) begin
      active_q_r <= '0;
    end else begin
      active_q_r[ctrl[STAGES].index] <= ctrl[STAGES].active;
    end
  end

  always_ff @(posedge clk_entry) begin
    eps_q_r[ctrl[STAGES].index]  <= eps_e;
    clip_q_r[ctrl[STAGES].index] <= clip_e;
    len_q_r[ctrl[STAGES].index]  <= ctrl[STAGES].len;
  end

  assign o_rd_active = active_q_r[i_rd_index];
  assign o_rd_eps = eps_q_r[i_rd_index];
  assign o_rd_clip = clip_q_r[i_rd_index];
  assign o_rd_len = len_q_r[i_rd_index];

  // Collect unused bits
  logic unused_bits;

  assign unused_bits = ^{clk_base, clk_field, field_vld_r, clk_cma[STAGES:STAGES-1]};

endmodule
