// Elastic buffer order proof

module hd_out_order_wrap
  import hd_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter bit SRST_EN = 1'b1,
    parameter int SPACING = 4,
    parameter int PF_DEPTH = 4,
    parameter bit QUEUE_CHECK = 1'b0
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

  // State the whole queue for induction
  // Every held symbol sits in exactly one place, oldest first: the output register, the prefetch
  // entries from the read pointer on, the RAM read in flight, the RAM words from the read pointer
  // on, and the word waiting for its write. Marks never decrease along the queue, so N is unique and
  // everything ahead of N is older than N.
  if (QUEUE_CHECK) begin : g_queue
    localparam int SLOTS = PF_DEPTH + DEPTH + 3;
    localparam int RAM_AW = $clog2(DEPTH);
    localparam int PF_AW = $clog2(PF_DEPTH);
    localparam int COUNT_W = HELD_W;

    logic [SLOTS-1:0] slot_valid;
    logic [SLOTS-1:0] slot_n;
    logic [SLOTS-1:0] slot_after;
    logic [SLOTS-1:0] slot_gap;
    logic [OUT_WORD_W-1:0] slot_word[SLOTS];
    logic [DEPTH:0] ram_used;

    assign ram_used = (DEPTH + 1)'(u_dut.ram_used);

    always_comb begin
      slot_word[0]  = u_dut.out_word_r;
      slot_valid[0] = u_dut.tvalid_r;
      for (int i = 0; i < PF_DEPTH; i++) begin
        slot_word[1+i]  = u_dut.pf_word[PF_AW'(u_dut.pf_rptr_r+PF_AW'(i))];
        slot_valid[1+i] = i < int'(u_dut.pf_count_r);
      end
      slot_word[PF_DEPTH+1]  = u_dut.u_ram.rdata_r;
      slot_valid[PF_DEPTH+1] = u_dut.rd_busy_r;
      for (int i = 0; i < DEPTH; i++) begin
        slot_word[PF_DEPTH+2+i]  = u_dut.u_ram.mem_r[RAM_AW'(u_dut.rptr_r+RAM_AW'(i))];
        slot_valid[PF_DEPTH+2+i] = i < int'(ram_used);
      end
      slot_word[SLOTS-1]  = u_dut.word_r;
      slot_valid[SLOTS-1] = u_dut.wr_pend_r;
      for (int i = 0; i < SLOTS; i++) begin
        slot_n[i]     = slot_word[i][0];
        slot_after[i] = slot_word[i][1];
        slot_gap[i]   = slot_word[i][OUT_WORD_W-1];
      end
    end

    // Find where the oldest symbol waits
    logic [DEPTH:0] held_in_ram;
    logic only_write;

    assign held_in_ram = u_dut.tvalid_r || u_dut.pf_count_r != '0 || u_dut.rd_busy_r ? '0 : ram_used;
    assign only_write = slot_valid == {1'b1, {(SLOTS - 1) {1'b0}}};

    // Count the held symbols, the older ones and N
    logic [COUNT_W-1:0] count_held;
    logic [COUNT_W-1:0] count_before;
    logic [COUNT_W-1:0] count_n;
    logic ordered;
    logic n_gap_ok;

    always_comb begin
      count_held = '0;
      count_before = '0;
      count_n = '0;
      ordered = 1'b1;
      n_gap_ok = 1'b1;
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_valid[i]) begin
          count_held = count_held + 1'b1;
          count_before = count_before + COUNT_W'(!slot_n[i] && !slot_after[i]);
          count_n = count_n + COUNT_W'(slot_n[i]);
          if (slot_n[i] && slot_after[i]) ordered = 1'b0;
          if (slot_n[i] && slot_gap[i] != ((i == SLOTS - 1 && arr_n_r) ? drop_run_r : n_gap_r)) begin
            n_gap_ok = 1'b0;
          end
          for (int j = i + 1; j < SLOTS; j++) begin
            if (slot_valid[j] && (slot_after[i] && !slot_after[j] || slot_n[i] && slot_n[j] ||
                                  slot_n[i] && !slot_after[j] || slot_n[j] && slot_after[i])) begin
              ordered = 1'b0;
            end
          end
        end
      end
    end

    // Check at every step, so that induction can assume the invariants between clock edges too
    always_comb begin
      p_started : assert (!started || rst_n);
      if (rst_n) begin
        p_driver : assert (!valid_r || (started && en_r && !srst_r && space_r == 3'(SPACING - 1)));
        p_driver_reset : assert (!srst_r || started);
        p_n_chosen : assert (!n_in_r || n_chosen_r);
        p_driver_spacing : assert (!arr_last_r || space_r == 3'(SPACING - 2));
        p_prefetch_ptr :
        assert (u_dut.pf_wptr_r == PF_AW'(u_dut.pf_rptr_r + PF_AW'(u_dut.pf_count_r)));
        p_prefetch_room : assert (int'(u_dut.pf_count_r) + int'(u_dut.rd_busy_r) <= PF_DEPTH);
        p_ram_used : assert (ram_used <= (DEPTH + 1)'(DEPTH));
        p_held_bound : assert (held <= HELD_W'(DEPTH));
        p_held_room : assert (!arr_last_r || full_at_arr_r || held_r < HELD_W'(DEPTH));
        p_queue_held : assert (count_held == COUNT_W'(held));
        p_queue_before : assert (count_before == COUNT_W'(before_held));
        p_queue_n : assert (count_n == COUNT_W'(n_held));
        p_queue_order : assert (ordered);
        p_queue_after : assert (n_chosen_r || (slot_valid & slot_after) == '0);
        p_queue_gap : assert (n_gap_ok);
        p_gap_pending : assert (u_dut.gap_pend_r == (arr_last_r ? overflow : drop_run_r));
        p_write_pending : assert (u_dut.wr_pend_r == kept);
        p_arrival_n : assert (!arr_n_r || (arr_last_r && n_chosen_r && !n_in_r && !arr_before_r));
        p_arrival_before : assert (!arr_before_r || arr_last_r);
        p_arrival_word :
        assert (!kept || slot_n[SLOTS-1] == arr_n_r &&
            slot_after[SLOTS-1] == (!arr_n_r && !arr_before_r) && !(slot_n[SLOTS-1] && slot_after[SLOTS-1]));

        // Bound the wait by the place of the oldest symbol
        p_wait_prefetch : assert (tvalid || u_dut.pf_count_r == '0 || wait_r <= WAIT_W'(5));
        p_wait_read :
        assert (tvalid || u_dut.pf_count_r != '0 || !slot_valid[PF_DEPTH+1] || wait_r <= WAIT_W'(4));
        p_wait_ram :
        assert (tvalid || held_in_ram == '0 || wait_r <= WAIT_W'(2) || (wait_r == WAIT_W'(3) && !u_dut.wr_pend_r));
        p_wait_write : assert (tvalid || !only_write || wait_r <= WAIT_W'(1));
        p_wait_valid : assert (!tvalid || wait_r <= WAIT_W'(6));

        // Repeat the stream properties below as immediate checks
        p_step_overflow : assert (overflow == (arr_last_r && full_at_arr_r));
        p_step_level : assert (level == (OUT_ADDR_W + 1)'(held));
        p_step_tag : assert (tag_done == tag_exp_r);
        p_step_n_once : assert (!(handshake && beat_n) || n_held);
        p_step_n_last : assert (!(handshake && beat_n) || before_held == '0);
        p_step_newer : assert (!(handshake && beat_after) || (n_chosen_r && !n_held));
        p_step_older : assert (!(handshake && beat_before) || before_held != '0);
        p_step_markers : assert (!(handshake && beat_n && beat_after));
        p_step_gap : assert (!(handshake && beat_n) || tuser[TUSER_GAP_BIT] == n_gap_r);
        p_step_progress : assert (wait_r < WAIT_W'(WAIT_MAX));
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
