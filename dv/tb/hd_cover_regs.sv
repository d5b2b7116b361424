// Register block cover points

module hd_cover_regs
  import hd_pkg::*;
#(
    // test_srst_in_commit_flight fails when the flight it measures is longer than this
    parameter int TAG_FLIGHT = 46
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_psel,
    input logic    i_srst,
    input logic    i_srst_request,
    input logic    i_commit_request,
    input logic    i_commit_apply,
    input logic    i_commit_at,
    input logic    i_commit_late,
    input logic    i_tagged,
    input symcnt_t i_slot_count
);

  typedef enum int {
    COMMIT_NEXT,
    COMMIT_AT_COUNT,
    COMMIT_LATE,
    COMMIT_WRAP
  } commit_kind_e;

  typedef enum int {
    ACCESS_AFTER_HARD,
    ACCESS_AFTER_SOFT
  } access_kind_e;

  commit_kind_e commit_kind;
  access_kind_e access_kind;
  int flight_cycle;

  covergroup cg_commit;
    cp_kind: coverpoint commit_kind {
      bins next_symbol = {COMMIT_NEXT};
      bins at_count = {COMMIT_AT_COUNT};
      bins late = {COMMIT_LATE};
      bins across_wrap = {COMMIT_WRAP};
    }
  endgroup

  covergroup cg_srst_flight;
    cp_cycle: coverpoint flight_cycle {bins cycle[] = {[0 : TAG_FLIGHT - 1]};}
  endgroup

  covergroup cg_first_access;
    cp_kind: coverpoint access_kind {
      bins after_hard_reset = {ACCESS_AFTER_HARD}; bins after_soft_reset = {ACCESS_AFTER_SOFT};
    }
  endgroup

  cg_commit u_commit = new();
  cg_srst_flight u_srst_flight = new();
  cg_first_access u_first_access = new();

  // Slot count at the commit write, to see a wrap before the apply
  symcnt_t request_count;
  logic rst_n_prev;
  logic srst_prev;

  always @(posedge i_clk) begin
    if (i_rst_n && i_commit_request) request_count = i_slot_count;

    // Classify each applied commit
    if (i_rst_n && i_commit_apply) begin
      if (!i_commit_at) commit_kind = COMMIT_NEXT;
      else if (i_commit_late) commit_kind = COMMIT_LATE;
      else commit_kind = COMMIT_AT_COUNT;
      u_commit.sample();
      if (i_commit_at && i_slot_count < request_count) begin
        commit_kind = COMMIT_WRAP;
        u_commit.sample();
      end
    end

    // Count the cycles of a tag's flight from its slot start
    if (!i_rst_n || i_commit_apply) flight_cycle = 0;
    else if (i_tagged) flight_cycle++;
    if (i_rst_n && i_srst_request && (i_commit_apply || i_tagged)) u_srst_flight.sample();

    // Access in the first cycle after each reset
    if (i_psel && i_rst_n && !rst_n_prev) begin
      access_kind = ACCESS_AFTER_HARD;
      u_first_access.sample();
    end
    if (i_psel && i_rst_n && rst_n_prev && srst_prev && !i_srst) begin
      access_kind = ACCESS_AFTER_SOFT;
      u_first_access.sample();
    end
    rst_n_prev = i_rst_n;
    srst_prev  = i_srst;
  end

endmodule

// Name every signal exactly, because an unknown name in a bind port would otherwise become an
// implicit net that never toggles and silently starves the covergroups
`default_nettype none

bind hd_regs hd_cover_regs u_cover_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_srst          (srst),
    .i_srst_request  (srst_request),
    .i_commit_request(u_commit.request),
    .i_commit_apply  (commit_apply),
    .i_commit_at     (u_commit.at_r),
    .i_commit_late   (commit_late),
    .i_tagged        (u_commit.state_r == u_commit.COMMIT_APPLIED),
    .i_slot_count    (i_slot_count)
);

`default_nettype wire
