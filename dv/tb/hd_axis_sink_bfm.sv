// LLR stream sink

module hd_axis_sink_bfm #(
    parameter int POL = 0,
    parameter int TDATA_W = 72,
    parameter int TUSER_W = 40
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_tvalid,
    output logic               o_tready,
    input  logic [TDATA_W-1:0] i_tdata,
    input  logic [TUSER_W-1:0] i_tuser
);

  // Ready pattern
  int ready_permille = 1000;
  int stall_permille = 0;
  int stall_min = 1;
  int stall_max = 1;
  bit hold_low = 1'b0;
  int stall_left = 0;

  // Beat record
  int fd = 0;
  longint cycle = 0;
  longint beats = 0;
  longint stall_cycles = 0;
  logic [TDATA_W-1:0] last_tdata;
  logic [TUSER_W-1:0] last_tuser;
  bit have_beat = 1'b0;

  initial begin
    string dir;
    string prefix;
    prefix = (POL == 0) ? "h" : "v";
    void'($value$plusargs("ready_permille=%d", ready_permille));
    void'($value$plusargs("stall_permille=%d", stall_permille));
    void'($value$plusargs("stall_min=%d", stall_min));
    void'($value$plusargs("stall_max=%d", stall_max));
    if ($value$plusargs("outdir=%s", dir)) fd = $fopen({dir, "/beats_", prefix, ".txt"}, "w");
    o_tready = 1'b0;
  end

  // Change the ready pattern
  task automatic set_pattern(input int ready, input int stall, input int low, input int high);
    ready_permille = ready;
    stall_permille = stall;
    stall_min = low;
    stall_max = (high < low) ? low : high;
    stall_left = 0;
  endtask

  // Mark an event in the beat record
  function automatic void note(input string text);
    if (fd != 0) $fwrite(fd, "# %0d %s\n", cycle, text);
  endfunction

  // Record beats and draw the next ready
  always @(posedge i_clk) begin
    logic ready_next;
    cycle++;
    if (i_rst_n && i_tvalid && o_tready) begin
      beats++;
      last_tdata = i_tdata;
      last_tuser = i_tuser;
      have_beat  = 1'b1;
      if (fd != 0) $fwrite(fd, "%0d %h %h\n", cycle, i_tdata, i_tuser);
    end
    if (hold_low) begin
      ready_next = 1'b0;
    end else if (stall_left > 0) begin
      stall_left--;
      ready_next = 1'b0;
    end else if (stall_permille > 0 && ($urandom % 1000) < stall_permille) begin
      stall_left = stall_min + ($urandom % (stall_max - stall_min + 1)) - 1;
      ready_next = 1'b0;
    end else begin
      ready_next = ($urandom % 1000) < ready_permille;
    end
    if (!ready_next) stall_cycles++;
    o_tready <= ready_next;
  end

  final if (fd != 0) $fclose(fd);

  // Stream protocol
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> i_tvalid);
  a_payload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> $stable(
      i_tdata
  ) && $stable(
      i_tuser
  ));
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_tvalid));
  a_payload_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> !$isunknown(
      i_tdata
  ) && !$isunknown(
      i_tuser
  ));
  a_tuser_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> i_tuser[TUSER_W-1:37] == 0);

endmodule
