// Elastic buffer order proof

module hd_out_order_wrap
  import hd_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter bit SRST_EN = 1'b1,
    parameter int SPACING = 4,
    parameter int PF_DEPTH = 4
) (
    input logic clk,
    input logic any_valid,
    input logic any_srst,
    input logic any_en,
    input logic any_tready,
    input logic any_pick,
    input logic any_tag
);

  localparam int HELD_W = $clog2(DEPTH) + 2;
  localparam int WAIT_W = 4;
  localparam int WAIT_MAX = 8;

  // Register the free inputs like a synchronous driver
  logic rst_n = 1'b0;
  logic started = 1'b0;
  logic valid_r;
  logic srst_r;
  logic en_r;
  logic tready_r;
  logic pick_r;
  logic tag_r;
  logic [2:0] space_r;
  logic space_ok;
  logic srst_pick;

  assign space_ok  = space_r == '0;
  assign srst_pick = any_srst && SRST_EN;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    started <= rst_n;
    valid_r <= rst_n && any_valid && any_en && !srst_pick && space_ok;
    srst_r <= rst_n && srst_pick;
    en_r <= any_en;
    tready_r <= any_tready;
    pick_r <= any_pick;
    tag_r <= any_tag;
    if (!rst_n) begin
      space_r <= '0;
    end else if (rst_n && any_valid && any_en && !srst_pick && space_ok) begin
      space_r <= 3'(SPACING - 1);
    end else if (!space_ok) begin
      space_r <= space_r - 3'd1;
    end
  end

  // Mark the tracked symbol N and every symbol after it
  logic n_chosen_r;
  logic is_n;
  llr_t [NLLR-1:0] llr;
  meta_t meta;

  assign is_n = pick_r && !n_chosen_r;

  always_comb begin
    llr = '0;
    llr[0][0] = is_n;
    llr[0][1] = n_chosen_r;
    meta.count = '0;
    meta.tag = tag_r;
  end

  logic tvalid;
  logic [M_TDATA_W-1:0] tdata;
  logic [M_TUSER_W-1:0] tuser;
  logic overflow;
  logic tag_done;
  logic [OUT_ADDR_W:0] level;

  hd_out #(
      .DEPTH   (DEPTH),
      .PF_DEPTH(PF_DEPTH)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_srst    (srst_r),
      .i_test_en (1'b0),
      .i_en      (en_r),
      .i_valid   (valid_r),
      .i_llr     (llr),
      .i_order   ('0),
      .i_lock    (1'b0),
      .i_meta    (meta),
      .o_tvalid  (tvalid),
      .i_tready  (tready_r),
      .o_tdata   (tdata),
      .o_tuser   (tuser),
      .o_overflow(overflow),
      .o_tag_done(tag_done),
      .o_level   (level)
  );

  // Classify the beat
  logic handshake;
  logic beat_n;
  logic beat_after;
  logic beat_before;

  assign handshake = tvalid && tready_r;
  assign beat_n = tdata[0];
  assign beat_after = tdata[1];
  assign beat_before = !beat_n && !beat_after;

  // Track the reference state
  logic arr_last_r;
  logic arr_before_r;
  logic arr_n_r;
  logic full_at_arr_r;
  logic tag_exp_r;
  logic drop_run_r;
  logic n_in_r;
  logic n_gap_r;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] before_r;
  logic [WAIT_W-1:0] wait_r;

  logic kept;
  logic offered_kept;
  logic n_held;
  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] before_held;

  assign kept = arr_last_r && !overflow;
  assign offered_kept = tvalid && !tready_r;
  assign n_held = n_in_r || (arr_n_r && !overflow);
  assign held = held_r + HELD_W'(kept);
  assign before_held = before_r + HELD_W'(kept && arr_before_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_chosen_r <= 1'b0;
      arr_last_r <= 1'b0;
      arr_before_r <= 1'b0;
      arr_n_r <= 1'b0;
      full_at_arr_r <= 1'b0;
      tag_exp_r <= 1'b0;
      drop_run_r <= 1'b0;
      n_in_r <= 1'b0;
      n_gap_r <= 1'b0;
      held_r <= '0;
      before_r <= '0;
      wait_r <= '0;
    end else begin
      n_chosen_r <= n_chosen_r || (valid_r && pick_r);
      arr_last_r <= valid_r;
      arr_before_r <= valid_r && !is_n && !n_chosen_r;
      arr_n_r <= valid_r && is_n;
      full_at_arr_r <= held == HELD_W'(DEPTH);
      tag_exp_r <= valid_r && tag_r;
      if (arr_n_r && !overflow) begin
        n_gap_r <= drop_run_r;
      end

      // A software reset keeps only a beat offered and not taken
      if (srst_r) begin
        drop_run_r <= 1'b0;
        n_in_r <= offered_kept && beat_n;
        held_r <= HELD_W'(offered_kept);
        before_r <= HELD_W'(offered_kept && beat_before);
        wait_r <= '0;
      end else begin
        if (arr_last_r) begin
          drop_run_r <= overflow;
        end
        n_in_r   <= n_held && !(handshake && beat_n);
        held_r   <= held - HELD_W'(handshake);
        before_r <= before_held - HELD_W'(handshake && beat_before);
        wait_r   <= (held != '0 && !tvalid) ? wait_r + 1'b1 : '0;
      end
    end
  end

  // Drop exactly when full, and count every drop
  p_overflow :
  assert property (@(posedge clk) !started || overflow == (arr_last_r && full_at_arr_r));

  p_level :
  assert property (@(posedge clk) !started || level == (OUT_ADDR_W + 1)'(held));

  p_tag :
  assert property (@(posedge clk) !started || tag_done == tag_exp_r);

  // Send N once, only if kept, after every older symbol and before every newer one
  p_n_once :
  assert property (@(posedge clk) !started || !(handshake && beat_n) || n_held);

  p_n_last_of_older :
  assert property (@(posedge clk) !started || !(handshake && beat_n) || before_held == '0);

  p_newer_after_n :
  assert property (@(posedge clk) !started || !(handshake && beat_after) || (n_chosen_r && !n_held));

  p_older_held :
  assert property (@(posedge clk) !started || !(handshake && beat_before) || before_held != '0);

  p_markers :
  assert property (@(posedge clk) !started || !(handshake && beat_n && beat_after));

  // Flag the gap on the first kept symbol after drops
  p_gap :
  assert property (@(posedge clk) !started || !(handshake && beat_n) || tuser[TUSER_GAP_BIT] == n_gap_r);

  // Bring every held symbol to the port
  p_progress :
  assert property (@(posedge clk) !started || wait_r < WAIT_W'(WAIT_MAX));

  // Cover the interesting cases
  c_kept_n :
  cover property (@(posedge clk) started && handshake && beat_n && $past(srst_r) && !srst_r);

  c_back_to_back :
  cover property (@(posedge clk) started && handshake && beat_after && $past(handshake && beat_n));

endmodule
