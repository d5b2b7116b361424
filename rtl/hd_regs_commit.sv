// Commit of the shadow registers

module hd_regs_commit
  import hd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_commit_write,
    input  logic           i_count_write,
    input  logic    [31:0] i_wdata,
    input  logic    [31:0] i_wmask,
    input  logic           i_slot_start,
    input  logic           i_slot_valid,
    input  logic    [ 1:0] i_slot_phase,
    input  symcnt_t        i_slot_count,
    input  logic           i_tag_done,
    input  logic           i_srst,
    input  logic           i_srst_request,
    input  logic           i_srst_nxt,
    output logic           o_apply,
    output logic           o_arm,
    output logic           o_done,
    output logic           o_late,
    output logic           o_pending,
    output logic    [31:0] o_word,
    output symcnt_t        o_count,
    output symcnt_t        o_done_count
);

  // COMMIT fields
  localparam int COMMIT_GO_LSB = 0;
  localparam int COMMIT_AT_LSB = 1;
  localparam int COMMIT_PENDING_LSB = 8;
  localparam int COMMIT_TAGGED_LSB = 9;
  localparam int COMMIT_LATE_LSB = 10;

  // Commit states
  localparam logic [1:0] COMMIT_IDLE = 2'd0;
  localparam logic [1:0] COMMIT_ARMED = 2'd1;
  localparam logic [1:0] COMMIT_APPLIED = 2'd2;

  logic [1:0] state_r;
  logic at_r;
  logic late_r;
  logic arm_r;
  logic off_target_r;
  symcnt_t count_r;
  symcnt_t done_r;

  logic [31:0] wbits;
  logic request;
  logic apply;
  logic done;
  logic late;
  logic [1:0] state_nxt;
  logic at_nxt;
  logic slot_last;
  logic next_negative;
  logic next_off_target;
  symcnt_t distance;

  assign wbits = i_wdata & i_wmask;
  assign request = i_commit_write & wbits[COMMIT_GO_LSB];
  assign apply = arm_r & i_slot_start;
  assign late = apply & at_r & off_target_r;

  // A software reset flushes the tagged symbol, so it completes an applied commit
  assign done = ((state_r == COMMIT_APPLIED) & i_tag_done)
              | (i_srst_request & ((state_r == COMMIT_APPLIED) | apply));

  always_comb begin
    state_nxt = state_r;
    if (request) begin
      state_nxt = COMMIT_ARMED;
    end else if (done) begin
      state_nxt = COMMIT_IDLE;
    end else if (apply) begin
      state_nxt = COMMIT_APPLIED;
    end

    at_nxt = at_r;
    if (i_commit_write && i_wmask[COMMIT_AT_LSB]) begin
      at_nxt = i_wdata[COMMIT_AT_LSB];
    end
  end

  // Check the count of the next slot one cycle ahead, so the arm is a flop. The count steps at
  // the end of the last slot phase, so a slot that follows immediately has the shown count plus
  // one. COMMIT_COUNT cannot change while a commit is armed, because such writes are refused.
  assign slot_last = i_slot_valid & (i_slot_phase == 2'd3);
  assign distance = i_slot_count - count_r;
  assign next_negative = distance[CNT_W-1] ^ (slot_last & (&distance[CNT_W-2:0]));
  assign next_off_target = slot_last ? ~(&distance) : (|distance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= COMMIT_IDLE;
      at_r <= 1'b0;
      late_r <= 1'b0;
      count_r <= '0;
      done_r <= '0;
      arm_r <= 1'b0;
      off_target_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      at_r <= at_nxt;
      arm_r <= (state_nxt == COMMIT_ARMED) & (~at_nxt | ~next_negative) & ~i_srst_nxt;
      off_target_r <= next_off_target;

      if (i_count_write) begin
        count_r <= (count_r & ~i_wmask) | wbits;
      end

      if (request) begin
        late_r <= 1'b0;
      end else if (apply) begin
        late_r <= late;
      end

      if (apply) begin
        done_r <= i_slot_count;
      end
    end
  end

  // COMMIT word
  always_comb begin
    o_word = '0;
    o_word[COMMIT_AT_LSB] = at_r;
    o_word[COMMIT_PENDING_LSB] = (state_r != COMMIT_IDLE);
    o_word[COMMIT_TAGGED_LSB] = (state_r == COMMIT_APPLIED);
    o_word[COMMIT_LATE_LSB] = late_r;
  end

  assign o_apply = apply;
  assign o_arm = arm_r;
  assign o_done = done;
  assign o_late = late;
  assign o_pending = (state_r != COMMIT_IDLE);
  assign o_count = count_r;
  assign o_done_count = done_r;

`ifndef SYNTHESIS
  // Due check of the shown count, as the arm would compute it in the slot itself
  logic slot_due;

  assign slot_due = (state_r == COMMIT_ARMED) && (!at_r || !distance[CNT_W-1]) && !i_srst;

  a_commit_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != 2'd3);

  a_commit_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request |-> (state_r == COMMIT_IDLE));

  a_commit_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apply |-> (state_r == COMMIT_ARMED) && i_slot_start);

  a_commit_arm_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != COMMIT_ARMED) |-> !o_arm);

  a_commit_arm_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_start |-> o_arm == slot_due);

  a_commit_late_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apply |-> late == (at_r && distance != '0));
`endif

endmodule
