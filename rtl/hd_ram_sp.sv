// One-port RAM

module hd_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 39
) (
    input  logic                     i_clk,
    input  logic                     i_ce,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write, or read with one cycle latency
  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

endmodule
