// APB4 master model

module hd_apb_bfm #(
    parameter int ADDR_W  = 12,
    parameter int TIMEOUT = 64
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [ADDR_W-1:0] o_paddr,
    output logic [      31:0] o_pwdata,
    output logic [       3:0] o_pstrb,
    output logic [       2:0] o_pprot,
    input  logic              i_pready,
    input  logic [      31:0] i_prdata,
    input  logic              i_pslverr
);

  int errors = 0;
  int transfers = 0;
  int wait_states = 0;
  logic last_err;
  logic [31:0] last_rdata;
  bit verbose = 1'b0;
  bit busy = 1'b0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    if ($test$plusargs("apb_verbose")) verbose = 1'b1;
  end

  // Run one transfer, setup phase in the cycle after the call
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic err);
    int waits;
    busy = 1'b1;

    // Drive one step after the edge, to stay clear of the sampling edge
    #1;
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : 32'h0;
    o_pstrb = write ? strb : 4'h0;
    o_pprot = 3'b000;
    @(posedge i_clk);
    #1;
    o_penable = 1'b1;
    waits = 0;
    do begin
      @(posedge i_clk);
      if (!i_pready) waits++;
      if (waits > TIMEOUT) begin
        $display("APB ERROR: no PREADY within %0d cycles at 0x%03h", TIMEOUT, addr);
        errors++;
        break;
      end
    end while (!i_pready);
    rdata = i_prdata;
    err   = i_pslverr;
    wait_states += waits;
    transfers++;
    #1;
    o_psel = 1'b0;
    o_penable = 1'b0;
    last_err = err;
    last_rdata = rdata;
    busy = 1'b0;
  endtask

  // Write with expected response
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    transfer(1'b1, addr, data, strb, rdata, err);
    if (verbose) $display("APB W 0x%03h 0x%08h strb %h err %0d", addr, data, strb, err);
    if (err !== expect_err) begin
      $display("APB ERROR: write 0x%03h data 0x%08h strb %h PSLVERR %b, expected %b", addr, data,
               strb, err, expect_err);
      errors++;
    end
  endtask

  // Read with expected response
  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      input bit expect_err = 1'b0);
    logic err;
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    if (verbose) $display("APB R 0x%03h 0x%08h err %0d", addr, data, err);
    if (err !== expect_err) begin
      $display("APB ERROR: read 0x%03h PSLVERR %b, expected %b", addr, err, expect_err);
      errors++;
    end
  endtask

  // Read and compare under a mask
  task automatic read_check(input logic [ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $display("APB ERROR: read 0x%03h = 0x%08h, expected 0x%08h mask 0x%08h", addr, data,
               expected, mask);
      errors++;
    end
  endtask

  // Master-side protocol
  a_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_penable
  ) |-> $past(
      o_psel
  ) && !$past(
      o_penable
  ));
  a_enable_needs_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_penable |-> o_psel);
  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable && !$rose(
      o_penable
  ) |-> $stable(
      o_paddr
  ) && $stable(
      o_pwrite
  ) && $stable(
      o_pwdata
  ) && $stable(
      o_pstrb
  ));
  a_read_no_strb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && !o_pwrite |-> o_pstrb == 4'h0);

  // Slave-side protocol
  a_pready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable |-> !$isunknown(
      i_pready
  ));
  a_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable && i_pready
                   |-> !$isunknown(
      i_pslverr
  ) && (o_pwrite || !$isunknown(
      i_prdata
  )));

endmodule
