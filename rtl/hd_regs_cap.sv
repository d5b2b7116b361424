// Indirect capture window

module hd_regs_cap
  import hd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_addr_write,
    input  logic [           31:0] i_wdata,
    input  logic [           31:0] i_wmask,
    input  logic                   i_advance,
    input  logic                   i_fetch,
    output logic                   o_wait,
    output logic [           31:0] o_addr_word,
    output logic [CAP_WORD_W-33:0] o_hold_hi,
    output logic                   o_cap_rd,
    output logic [ CAP_ADDR_W-1:0] o_cap_addr,
    input  logic [ CAP_WORD_W-1:0] i_cap_rdata,
    input  logic                   i_cap_rvalid
);

  // CAP_ADDR fields
  localparam int CAP_ADDR_INDEX_LSB = 0;
  localparam int CAP_ADDR_AUTO_INC_LSB = 16;
  localparam int CAP_HIGH_W = CAP_WORD_W - 32;

  logic [CAP_ADDR_W-1:0] index_r;
  logic auto_r;
  logic rd_r;
  logic wait_r;
  logic [CAP_HIGH_W-1:0] hold_hi_r;
  logic [31:0] addr_written;

  // CAP_ADDR word
  always_comb begin
    o_addr_word = '0;
    o_addr_word[CAP_ADDR_INDEX_LSB+:CAP_ADDR_W] = index_r;
    o_addr_word[CAP_ADDR_AUTO_INC_LSB] = auto_r;
  end

  assign addr_written = (o_addr_word & ~i_wmask) | (i_wdata & i_wmask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      auto_r <= 1'b0;
      rd_r <= 1'b0;
      wait_r <= 1'b0;
      hold_hi_r <= '0;
    end else begin
      if (i_addr_write) begin
        index_r <= addr_written[CAP_ADDR_INDEX_LSB+:CAP_ADDR_W];
        auto_r  <= addr_written[CAP_ADDR_AUTO_INC_LSB];
      end else if (i_advance && auto_r) begin
        index_r <= index_r + 1'b1;
      end

      // Hold PREADY low from the access phase until the word arrives
      rd_r <= i_fetch;
      if (i_fetch) begin
        wait_r <= 1'b1;
      end else if (i_cap_rvalid) begin
        wait_r <= 1'b0;
      end

      if (i_cap_rvalid) begin
        hold_hi_r <= i_cap_rdata[CAP_WORD_W-1:32];
      end
    end
  end

  assign o_wait = wait_r;
  assign o_hold_hi = hold_hi_r;
  assign o_cap_rd = rd_r;
  assign o_cap_addr = index_r;

  // The low half goes straight to the read data register
  logic unused;
  assign unused = ^i_cap_rdata[31:0];

`ifndef SYNTHESIS
  logic [2:0] wait_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_cycles_r <= '0;
    end else begin
      wait_cycles_r <= wait_r ? wait_cycles_r + 1'b1 : '0;
    end
  end

  a_cap_rvalid_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_rvalid |-> wait_r && !o_cap_rd);

  a_cap_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles_r <= 3'd5);
`endif

endmodule
