// Carrier clock gates of the shared stages

module hd_carrier_gate
  import hd_pkg::*;
#(
    parameter int PIPE_STAGES = CAR_FD_PUSH,
    parameter int DEC_STAGES  = 7,
    parameter int AGE_STAGE   = 14,
    parameter int HOLD_STAGE  = 5
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_test_en,
    input  logic                         i_en,
    input  logic [      PIPE_STAGES-1:0] i_pipe_valid,
    input  logic [        PIPE_STAGES:0] i_fd_valid,
    input  logic [       DEC_STAGES-1:0] i_dec_valid,
    input  logic                         i_queue,
    input  logic                         i_store,
    output logic [PIPE_STAGES:CAR_FD_EN] o_clk_fd,
    output logic                         o_clk_age,
    output logic                         o_clk_rot_first,
    output logic                         o_clk_rot_second,
    output logic                         o_clk_err_first,
    output logic                         o_clk_err_second,
    output logic                         o_clk_index_first,
    output logic                         o_clk_index_second,
    output logic                         o_clk_weight_first,
    output logic                         o_clk_weight_second,
    output logic                         o_clk_scale_first,
    output logic                         o_clk_scale_second,
    output logic                         o_clk_ref_first,
    output logic                         o_clk_ref_second,
    output logic                         o_clk_cross_first,
    output logic                         o_clk_cross_second,
    output logic                         o_clk_queue,
    output logic                         o_clk_store,
    output logic                         o_clk_hold
);

  // Frequency detector stages run only for symbols in FD mode
  for (genvar s = CAR_FD_EN; s <= PIPE_STAGES; s++) begin : g_gate_fd
    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & i_fd_valid[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (o_clk_fd[s])
    );
  end

  hd_clock_gate u_gate_age (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_pipe_valid[AGE_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_age)
  );

  // Rotator products: squares in cycle 4 for FD symbols, rotation in cycles 6 and 7
  hd_clock_gate u_gate_rot_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[4] | i_pipe_valid[6] | i_pipe_valid[7])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_rot_first)
  );

  hd_clock_gate u_gate_rot_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[5] | i_pipe_valid[7] | i_pipe_valid[8])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_rot_second)
  );

  // Error products: derotation in cycles 0 and 1, DD detector in cycle 2
  hd_clock_gate u_gate_err_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_dec_valid[0] | i_dec_valid[1] | i_dec_valid[2])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_err_first)
  );

  hd_clock_gate u_gate_err_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_dec_valid[1] | i_dec_valid[2] | i_dec_valid[3])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_err_second)
  );

  // Weight index in error cycles 1 and 2, weighting in cycles 5 and 6
  hd_clock_gate u_gate_index_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_dec_valid[1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_index_first)
  );

  hd_clock_gate u_gate_index_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_dec_valid[2]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_index_second)
  );

  hd_clock_gate u_gate_weight_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_dec_valid[HOLD_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_weight_first)
  );

  hd_clock_gate u_gate_weight_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_dec_valid[HOLD_STAGE+1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_weight_second)
  );

  // Ring scaling in cycles 10 and 11, reference scaling in 14 and 15, cross product in 17 and 18
  hd_clock_gate u_gate_scale_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[10] | i_fd_valid[11])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_scale_first)
  );

  hd_clock_gate u_gate_scale_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[11] | i_fd_valid[12])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_scale_second)
  );

  hd_clock_gate u_gate_ref_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[14] | i_fd_valid[15])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_ref_first)
  );

  hd_clock_gate u_gate_ref_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[15] | i_fd_valid[16])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_ref_second)
  );

  hd_clock_gate u_gate_cross_first (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[17] | i_fd_valid[18])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_cross_first)
  );

  hd_clock_gate u_gate_cross_second (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_fd_valid[18] | i_fd_valid[19])) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_cross_second)
  );

  hd_clock_gate u_gate_queue (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_queue) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_queue)
  );

  hd_clock_gate u_gate_store (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_store) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_store)
  );

  // Hold stage of the DD detector output
  hd_clock_gate u_gate_hold (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_dec_valid[HOLD_STAGE-1]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (o_clk_hold)
  );

  // The last detector stage and the first stages of the chain have gates of their own
  logic unused_valid;

  assign unused_valid = ^{i_fd_valid[PIPE_STAGES], i_fd_valid[3:0], i_pipe_valid[PIPE_STAGES-1:AGE_STAGE+1],
                          i_pipe_valid[AGE_STAGE-1:9], i_pipe_valid[5:0]};

`ifndef SYNTHESIS
  // Each shared multiplier serves one symbol at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_fd_valid[4], i_pipe_valid[6], i_pipe_valid[7]}
  ))
  else $error("hd_carrier_gate: rotator products claimed twice in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_dec_valid[2:0]))
  else $error("hd_carrier_gate: error products claimed twice in one cycle");
`endif

endmodule
