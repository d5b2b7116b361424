// Gated delay chain

module hd_pipe #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_test_en,
    input  logic                        i_en,
    input  logic                        i_valid,
    input  logic [WIDTH-1:0]            i_data,
    output logic [ STAGES:1]            o_valid,
    output logic [ STAGES:1][WIDTH-1:0] o_data,
    output logic [ STAGES:1]            o_clk
);

  // Valid chain
  logic [STAGES:1] valid_r;
  logic [STAGES-1:0] valid;

  assign valid = STAGES'({valid_r, i_valid});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid;
    end
  end

  // Stage clock gates
  for (genvar s = 1; s <= STAGES; s++) begin : g_gate
    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((i_en & valid[s-1]) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (o_clk[s])
    );
  end

  // Payload chain
  logic [STAGES:0][WIDTH-1:0] data;

  assign data[0] = i_data;

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    logic [WIDTH-1:0] data_r;

    always_ff @(posedge o_clk[s]) begin
      data_r <= data[s-1];
    end

    assign data[s] = data_r;
  end

  assign o_valid = valid_r;
  assign o_data  = data[STAGES:1];

`ifndef SYNTHESIS
  // Each stage takes the valid of the one before
  for (genvar s = 1; s <= STAGES; s++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid[s-1] |=> valid_r[s])
    else $error("hd_pipe: valid lost at stage %0d", s);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid[s-1] |=> !valid_r[s])
    else $error("hd_pipe: valid created at stage %0d", s);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en && valid[s-1]) |=> data[s] == $past(
        data[s-1]
    ))
    else $error("hd_pipe: payload not taken at stage %0d", s);
  end

  assert property (@(posedge i_clk) !i_rst_n |=> valid_r == '0)
  else $error("hd_pipe: valid chain not cleared by reset");
`endif

endmodule
