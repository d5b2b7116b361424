// One-port RAM, ASAP7 macros

module hd_ram_sp
  import hd_pkg::*;
#(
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

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * MACRO_WIDTH;

  if (DEPTH * WIDTH > RAM_MACRO_MIN_BITS) begin : g_macro
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_rd_r;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0] rdata_row;

    // Split the address into row and macro word
    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Remember the row of a read for the output mux
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        row_rd_r <= row;
      end
    end

    // Place the macros, sliced in width and stacked in depth
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce && row == ROW_W'(r)),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = rdata_row[row_rd_r][WIDTH-1:0];
  end else begin : g_flops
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
  end

endmodule
