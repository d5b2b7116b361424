// Carrier frequency estimator schedule

module hd_carrier_fe_seq
  import hd_pkg::*;
#(
    parameter int Z_STAGE = 10,
    parameter int LOAD_STAGE = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_test_en,
    input  logic                         i_en,
    input  logic                         i_valid,
    input  car_fe_ctl_t                  i_fe_ctl,
    input  logic                         i_open_valid,
    output logic                         o_clk_sq_first,
    output logic                         o_clk_sq_second,
    output logic                         o_sq_im,
    output logic                         o_clk_u_first,
    output logic                         o_clk_u_second,
    output logic                         o_u_im,
    output logic                         o_clk_s_re,
    output logic                         o_clk_s_im,
    output logic                         o_clk_s_keep,
    output logic                         o_clk_sum_re,
    output logic                         o_clk_sum_im,
    output logic                         o_open,
    output logic                         o_clk_mean_re,
    output logic                         o_clk_mean_im,
    output logic                         o_mean_im,
    output logic        [CAR_FE_B_W-1:0] o_mean_b,
    output logic                         o_clk_sat,
    output logic                         o_sat_block_end,
    output logic                         o_sat_valid,
    output logic                         o_clk_prod_first,
    output logic                         o_clk_prod_second,
    output logic        [           1:0] o_prod_sel,
    output logic                         o_clk_pair_re,
    output logic                         o_clk_pair_im,
    output logic                         o_pair_zero,
    output logic                         o_pair_sub,
    output logic                         o_clk_prev,
    output logic                         o_clk_mag,
    output logic                         o_clk_shift,
    output logic                         o_clk_cordic,
    output logic                         o_cordic_start,
    output logic        [           3:0] o_iter,
    output logic                         o_clk_delta,
    output logic        [CAR_FE_B_W-1:0] o_delta_b,
    output logic                         o_busy
);

  // Cycles from the arrival of a symbol
  localparam int SQ_RE = Z_STAGE;
  localparam int SQ_IM = Z_STAGE + 1;
  localparam int S_RE = Z_STAGE + 3;
  localparam int S_IM = Z_STAGE + 4;
  localparam int U_RE = Z_STAGE + 4;
  localparam int U_IM = Z_STAGE + 5;
  localparam int SUM_RE = Z_STAGE + 7;
  localparam int SUM_IM = Z_STAGE + 8;
  localparam int S_KEEP = Z_STAGE + 8;
  localparam int MEAN_RE = Z_STAGE + 7;
  localparam int MEAN_IM = Z_STAGE + 8;
  localparam int SAT = Z_STAGE + 9;
  localparam int PROD = Z_STAGE + 8;
  localparam int PAIR = Z_STAGE + 10;
  localparam int MAG = Z_STAGE + 14;
  localparam int STAGES = MAG;
  localparam int STEP_W = 5;
  localparam int STEP_SHIFT = 1;
  localparam int STEP_START = 2;
  localparam int STEP_ITER = 3;
  localparam int STEP_DELTA = STEP_ITER + CAR_FE_ITER;

  typedef struct packed {
    logic block_end;
    logic first_block;
    logic stage_end;
    logic [CAR_FE_B_W-1:0] b;
  } side_t;

  // Control of the symbols with acc, one stage per cycle
  side_t side_in;
  logic [STAGES:1] acc_r;
  logic [STAGES:1][$bits(side_t)-1:0] side_all;
  logic [STAGES:1] clk_acc;
  logic [STAGES:0] acc;
  logic [STAGES:0] block;
  logic [STAGES:0] pair;
  side_t side[STAGES:0];

  assign side_in = '{
          block_end: i_fe_ctl.block_end,
          first_block: i_fe_ctl.first_block,
          stage_end: i_fe_ctl.stage_end,
          b: i_fe_ctl.b
      };

  hd_pipe #(
      .WIDTH ($bits(side_t)),
      .STAGES(STAGES)
  ) u_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_valid & i_fe_ctl.acc),
      .i_data   (side_in),
      .o_valid  (acc_r),
      .o_data   (side_all),
      .o_clk    (clk_acc)
  );

  assign acc = {acc_r, i_valid & i_fe_ctl.acc};
  assign side[0] = side_in;

  for (genvar s = 1; s <= STAGES; s++) begin : g_side
    assign side[s] = side_t'(side_all[s]);
  end

  // Block ends, and the block ends that form a product with the block before
  for (genvar s = 0; s <= STAGES; s++) begin : g_block
    assign block[s] = acc[s] & side[s].block_end;
    assign pair[s]  = block[s] & ~side[s].first_block;
  end

  // Stage registers of the fourth power and the block sum
  assign o_clk_s_re   = clk_acc[S_RE];
  assign o_clk_s_im   = clk_acc[S_IM];
  assign o_clk_s_keep = clk_acc[S_KEEP];
  assign o_clk_sum_re = clk_acc[SUM_RE];
  assign o_clk_sum_im = clk_acc[SUM_IM];
  assign o_clk_sat    = clk_acc[SAT];

  // Squarers of z and of s, real part then imaginary part, so that the uses of each stay within
  // the slot of one symbol
  hd_clock_gate u_gate_sq_first (
      .i_clk    (i_clk),
      .i_en     (i_en & (acc[SQ_RE] | acc[SQ_IM])),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_sq_first)
  );

  hd_clock_gate u_gate_sq_second (
      .i_clk    (i_clk),
      .i_en     (i_en & (acc[SQ_RE+1] | acc[SQ_IM+1])),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_sq_second)
  );

  hd_clock_gate u_gate_u_first (
      .i_clk    (i_clk),
      .i_en     (i_en & (acc[U_RE] | acc[U_IM])),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_u_first)
  );

  hd_clock_gate u_gate_u_second (
      .i_clk    (i_clk),
      .i_en     (i_en & (acc[U_RE+1] | acc[U_IM+1])),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_u_second)
  );

  assign o_sq_im = acc[SQ_IM];
  assign o_u_im  = acc[U_IM];

  // Every symbol closes or keeps the open block
  logic clk_open;
  logic open_r;

  hd_clock_gate u_gate_open (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_open_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_open)
  );

  always_ff @(posedge clk_open) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= acc[SUM_IM-1] & ~side[SUM_IM-1].block_end;
    end
  end

  assign o_open = open_r;

  // Block mean, real part then imaginary part
  hd_clock_gate u_gate_mean_re (
      .i_clk    (i_clk),
      .i_en     (i_en & block[MEAN_RE]),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_mean_re)
  );

  hd_clock_gate u_gate_mean_im (
      .i_clk    (i_clk),
      .i_en     (i_en & block[MEAN_IM]),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_mean_im)
  );

  assign o_mean_im = acc[MEAN_IM];
  assign o_mean_b = acc[MEAN_IM] ? side[MEAN_IM].b : side[MEAN_RE].b;
  assign o_sat_block_end = side[SAT-1].block_end;
  assign o_sat_valid = acc[SAT];

  // Product with the block before, one term per cycle
  hd_clock_gate u_gate_prod_first (
      .i_clk    (i_clk),
      .i_en     (i_en & (pair[PROD] | pair[PROD+1] | pair[PROD+2] | pair[PROD+3])),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_prod_first)
  );

  hd_clock_gate u_gate_prod_second (
      .i_clk    (i_clk),
      .i_en     (i_en & (pair[PROD+1] | pair[PROD+2] | pair[PROD+3] | pair[PROD+4])),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_prod_second)
  );

  always_comb begin
    o_prod_sel = 2'd0;
    if (acc[PROD+1]) o_prod_sel = 2'd1;
    if (acc[PROD+2]) o_prod_sel = 2'd2;
    if (acc[PROD+3]) o_prod_sel = 2'd3;
  end

  // Product sum: a first block clears it, every later block adds two terms to each part
  hd_clock_gate u_gate_pair_re (
      .i_clk    (i_clk),
      .i_en     ((i_en & (block[PAIR] | pair[PAIR+1])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_pair_re)
  );

  hd_clock_gate u_gate_pair_im (
      .i_clk    (i_clk),
      .i_en     ((i_en & (block[PAIR+2] | pair[PAIR+3])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_pair_im)
  );

  assign o_pair_zero = ~i_rst_n | (block[PAIR] & side[PAIR].first_block)
      | (block[PAIR+2] & side[PAIR+2].first_block);
  assign o_pair_sub = acc[PAIR+3];

  hd_clock_gate u_gate_prev (
      .i_clk    (i_clk),
      .i_en     ((i_en & block[PROD+3]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_prev)
  );

  // Angle steps after the end of a stage: magnitude, shift, start, iterations and estimate
  logic stage_end;
  logic clk_step;
  logic [STEP_W-1:0] step_r;
  logic [CAR_FE_B_W-1:0] b_r;

  assign stage_end = block[MAG] & side[MAG].stage_end;

  hd_clock_gate u_gate_step (
      .i_clk    (i_clk),
      .i_en     ((i_en & (stage_end | (step_r != '0))) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_step)
  );

  always_ff @(posedge clk_step) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (step_r == STEP_W'(STEP_DELTA)) begin
      step_r <= '0;
    end else if (step_r != '0 || stage_end) begin
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge clk_step) begin
    if (stage_end) begin
      b_r <= side[MAG].b;
    end
  end

  hd_clock_gate u_gate_mag (
      .i_clk    (i_clk),
      .i_en     (i_en & stage_end),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_mag)
  );

  hd_clock_gate u_gate_shift (
      .i_clk    (i_clk),
      .i_en     (i_en & (step_r == STEP_W'(STEP_SHIFT))),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_shift)
  );

  hd_clock_gate u_gate_cordic (
      .i_clk    (i_clk),
      .i_en     (i_en & (step_r >= STEP_W'(STEP_START)) & (step_r < STEP_W'(STEP_DELTA))),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_cordic)
  );

  hd_clock_gate u_gate_delta (
      .i_clk    (i_clk),
      .i_en     ((i_en & (step_r == STEP_W'(STEP_DELTA))) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_delta)
  );

  assign o_cordic_start = step_r == STEP_W'(STEP_START);
  assign o_iter = 4'(step_r - STEP_W'(STEP_ITER));
  assign o_delta_b = b_r;

  // Busy from a stage end behind the loop's integrator until the estimate is written
  logic [MAG:LOAD_STAGE+1] stage_end_in_pipe;

  for (genvar s = LOAD_STAGE + 1; s <= MAG; s++) begin : g_busy
    assign stage_end_in_pipe[s] = acc[s] & side[s].stage_end;
  end

  assign o_busy = (|stage_end_in_pipe) | (step_r != '0);

  // The quiet flag and the load act in the loop, and the stage registers below the product sum and
  // the first squaring read only part of the pipe
  logic unused_pipe;

  assign unused_pipe = ^{i_fe_ctl.quiet, i_fe_ctl.load, clk_acc[STAGES:SAT+1], clk_acc[SUM_RE-1:S_IM+1],
                         clk_acc[S_RE-1:1]};

`ifndef SYNTHESIS
  // A stage ends only after the angle of the one before is done
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_end |-> step_r == '0)
  else $error("hd_carrier_fe_seq: stage end while the angle of the last stage is running");

  // The product sum holds still while its angle is taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_r != '0 && step_r <= STEP_W'(STEP_START)) |-> !(|block[PAIR+3:PAIR]))
  else $error("hd_carrier_fe_seq: product sum written while its angle is taken");

`endif

endmodule
