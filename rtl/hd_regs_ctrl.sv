// Control actions and software reset

module hd_regs_ctrl
  import hd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_write,
    input  logic    [31:0] i_wdata,
    input  logic    [31:0] i_wmask,
    input  logic           i_slot_start,
    input  symcnt_t        i_slot_count,
    output logic           o_running,
    output logic           o_idle,
    output logic           o_restart_pending,
    output logic           o_capture_pending,
    output logic           o_snapshot_pending,
    output logic           o_srst_request,
    output logic           o_srst_nxt,
    output logic           o_srst,
    output logic           o_restart,
    output logic           o_capture,
    output logic           o_snapshot,
    output symcnt_t        o_action_count
);

  localparam int SRST_CNT_W = $clog2(SRST_CYCLES + 1);

  // Control state
  logic running_r;
  logic idle_r;
  logic restart_pending_r;
  logic capture_pending_r;
  logic snapshot_pending_r;
  logic srst_r;
  logic [SRST_CNT_W-1:0] srst_count_r;
  symcnt_t action_count_r;

  // Requests of a CTRL write
  logic [31:0] wbits;
  logic start_request;
  logic stop_request;
  logic srst_request;
  logic restart_request;
  logic capture_request;
  logic snapshot_request;

  assign wbits = i_wdata & i_wmask;
  assign start_request = i_write & wbits[CTRL_START];
  assign stop_request = i_write & wbits[CTRL_STOP];
  assign srst_request = i_write & wbits[CTRL_SRST];
  assign restart_request = i_write & wbits[CTRL_RESTART];
  assign capture_request = i_write & wbits[CTRL_CAPTURE];
  assign snapshot_request = i_write & wbits[CTRL_SNAPSHOT];

  // Issue pending actions together at a slot start outside a software reset
  logic action_slot;
  logic restart_issue;
  logic capture_issue;
  logic snapshot_issue;
  logic srst_nxt;
  logic [SRST_CNT_W-1:0] srst_count_nxt;

  assign action_slot = i_slot_start & ~srst_r;
  assign restart_issue = restart_pending_r & action_slot;
  assign capture_issue = capture_pending_r & action_slot;
  assign snapshot_issue = snapshot_pending_r & action_slot;

  always_comb begin
    srst_count_nxt = srst_count_r;
    if (srst_request) begin
      srst_count_nxt = SRST_CNT_W'(SRST_CYCLES);
    end else if (srst_count_r != '0) begin
      srst_count_nxt = srst_count_r - 1'b1;
    end
  end

  assign srst_nxt = (srst_count_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      idle_r <= 1'b0;
      restart_pending_r <= 1'b0;
      capture_pending_r <= 1'b0;
      snapshot_pending_r <= 1'b0;
      srst_count_r <= '0;
      srst_r <= 1'b0;
      action_count_r <= '0;
    end else begin
      if (srst_request || stop_request) begin
        running_r <= 1'b0;
      end else if (start_request) begin
        running_r <= 1'b1;
      end

      if (i_write && i_wmask[CTRL_IDLE]) begin
        idle_r <= i_wdata[CTRL_IDLE];
      end

      // Merge a request with a pending one of the same action
      if (restart_issue) begin
        restart_pending_r <= 1'b0;
      end else if (restart_request) begin
        restart_pending_r <= 1'b1;
      end

      if (capture_issue) begin
        capture_pending_r <= 1'b0;
      end else if (capture_request) begin
        capture_pending_r <= 1'b1;
      end

      if (snapshot_issue) begin
        snapshot_pending_r <= 1'b0;
      end else if (snapshot_request) begin
        snapshot_pending_r <= 1'b1;
      end

      if (restart_issue || capture_issue || snapshot_issue) begin
        action_count_r <= i_slot_count + 1'b1;
      end

      srst_count_r <= srst_count_nxt;
      srst_r <= srst_nxt;
    end
  end

  assign o_running = running_r;
  assign o_idle = idle_r;
  assign o_restart_pending = restart_pending_r;
  assign o_capture_pending = capture_pending_r;
  assign o_snapshot_pending = snapshot_pending_r;
  assign o_srst_request = srst_request;
  assign o_srst_nxt = srst_nxt;
  assign o_srst = srst_r;
  assign o_restart = restart_issue;
  assign o_capture = capture_issue;
  assign o_snapshot = snapshot_issue;
  assign o_action_count = action_count_r;

`ifndef SYNTHESIS
  // Software reset requests of the last SRST_CYCLES cycles
  logic [SRST_CYCLES-1:0] srst_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srst_history_r <= '0;
    end else begin
      srst_history_r <= {srst_history_r[SRST_CYCLES-2:0], srst_request};
    end
  end

  a_srst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srst == (srst_history_r != '0));

  a_restart_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart |-> i_slot_start && !o_srst);

  a_capture_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture |-> i_slot_start && !o_srst);

  a_snapshot_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snapshot |-> i_slot_start && !o_srst);
`endif

endmodule
