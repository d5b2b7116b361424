// Equalizer adder tree

module hd_feq_tree #(
    parameter int N_LEAF = 32,
    parameter int IN_W   = 35,
    parameter int OUT_W  = IN_W + $clog2(N_LEAF)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_test_en,
    input  logic                        i_en,
    input  logic                        i_valid,
    input  logic [N_LEAF-1:0][IN_W-1:0] i_re,
    input  logic [N_LEAF-1:0][IN_W-1:0] i_im,
    output logic                        o_valid,
    output logic [ OUT_W-1:0]           o_re,
    output logic [ OUT_W-1:0]           o_im
);

  localparam int N_LEVEL = $clog2(N_LEAF);

  // One registered pairwise level per stage
  for (genvar level = 0; level < N_LEVEL; level++) begin : g_level
    localparam int N_NODE = N_LEAF >> (level + 1);
    localparam int IN_NODE_W = IN_W + level;
    localparam int NODE_W = IN_NODE_W + 1;

    logic vld_in;
    logic [2*N_NODE-1:0][IN_NODE_W-1:0] re_in;
    logic [2*N_NODE-1:0][IN_NODE_W-1:0] im_in;
    logic vld_r;
    logic [N_NODE-1:0][NODE_W-1:0] re_r;
    logic [N_NODE-1:0][NODE_W-1:0] im_r;
    logic clk_level;

    if (level == 0) begin : g_leaf
      assign vld_in = i_valid;
      assign re_in  = i_re;
      assign im_in  = i_im;
    end else begin : g_inner
      assign vld_in = g_level[level-1].vld_r;
      assign re_in  = g_level[level-1].re_r;
      assign im_in  = g_level[level-1].im_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vld_r <= 1'b0;
      end else begin
        vld_r <= vld_in;
      end
    end

    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & vld_in) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_level)
    );

    always_ff @(posedge clk_level) begin
      for (int node = 0; node < N_NODE; node++) begin
        re_r[node] <= unsigned'(NODE_W'($signed(
            re_in[2*node]
        )) + NODE_W'($signed(
            re_in[2*node+1]
        )));
        im_r[node] <= unsigned'(NODE_W'($signed(
            im_in[2*node]
        )) + NODE_W'($signed(
            im_in[2*node+1]
        )));
      end
    end
  end

  assign o_valid = g_level[N_LEVEL-1].vld_r;
  assign o_re = g_level[N_LEVEL-1].re_r[0];
  assign o_im = g_level[N_LEVEL-1].im_r[0];

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (N_LEAF == (1 << N_LEVEL));
    assert (N_LEVEL >= 1);
  end
`endif

endmodule
