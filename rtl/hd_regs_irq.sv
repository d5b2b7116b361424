// Interrupt status and enable

module hd_regs_irq
  import hd_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_status_write,
    input  logic                 i_enable_write,
    input  logic      [    31:0] i_wdata,
    input  logic      [    31:0] i_wmask,
    input  logic      [NSAT-1:0] i_sat,
    input  logic                 i_commit_done,
    input  logic                 i_commit_late,
    input  logic      [     1:0] i_lock,
    input  hw_event_t            i_hw_event,
    output logic      [NIRQ-1:0] o_status,
    output logic      [NIRQ-1:0] o_enable,
    output logic                 o_irq
);

  // Guard trips are counted beside the saturations but set their own bit
  localparam logic [NSAT-1:0] GUARD_EVENTS = (NSAT'(1) << DFE_GUARD_H) | (NSAT'(1) << DFE_GUARD_V);
  localparam logic [NSAT-1:0] GUARD_PRESENT =
      (NSAT'(1) << DFE_GUARD_H) | (NSAT'(NPOL > 1) << DFE_GUARD_V);

  logic [NIRQ-1:0] status_r;
  logic [NIRQ-1:0] enable_r;
  logic [1:0] lock_r;
  logic [NIRQ-1:0] wbits;
  logic [NIRQ-1:0] set;
  logic [NIRQ-1:0] clear;

  assign wbits = i_wdata[NIRQ-1:0] & i_wmask[NIRQ-1:0];

  // Collect the events
  always_comb begin
    set = '0;
    set[IRQ_OVF_H] = i_sat[OVF_OUT_H];
    set[IRQ_OVF_V] = (NPOL > 1) & i_sat[OVF_OUT_V];
    set[IRQ_COMMIT_DONE] = i_commit_done;
    set[IRQ_COMMIT_LATE] = i_commit_late;
    set[IRQ_LOCK] = |(i_lock & ~lock_r);
    set[IRQ_LOSS] = |(~i_lock & lock_r);
    set[IRQ_ACQ_FAIL] = i_hw_event.acq_fail;
    set[IRQ_CAPTURE_DONE] = i_hw_event.capture_done;
    set[IRQ_SNAPSHOT_DONE] = i_hw_event.snapshot_done;
    set[IRQ_SAT] = |(i_sat & ~GUARD_EVENTS);
    set[IRQ_GUARD] = |(i_sat & GUARD_PRESENT);

    clear = i_status_write ? wbits : '0;
  end

  // Set wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      enable_r <= '0;
      lock_r   <= '0;
    end else begin
      status_r <= (status_r & ~clear) | set;
      if (i_enable_write) begin
        enable_r <= (enable_r & ~i_wmask[NIRQ-1:0]) | wbits;
      end
      lock_r <= i_lock;
    end
  end

  assign o_status = status_r;
  assign o_enable = enable_r;
  assign o_irq = |(status_r & enable_r);

  // Upper data bits are not interrupt bits
  logic unused;
  assign unused = ^{i_wdata[31:NIRQ], i_wmask[31:NIRQ]};

`ifndef SYNTHESIS
  logic [NIRQ-1:0] set_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_prev_r <= '0;
    end else begin
      set_prev_r <= set;
    end
  end

  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (status_r & set_prev_r) == set_prev_r);
`endif

endmodule
