// Elastic buffer and stream master

module hd_out
  import hd_pkg::*;
#(
    parameter int DEPTH = OUT_DEPTH,
    parameter int PF_DEPTH = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_srst,
    input  logic                   i_test_en,
    input  logic                   i_en,
    input  logic                   i_valid,
    input  llr_t   [     NLLR-1:0] i_llr,
    input  order_t                 i_order,
    input  logic                   i_lock,
    input  meta_t                  i_meta,
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic   [M_TDATA_W-1:0] o_tdata,
    output logic   [M_TUSER_W-1:0] o_tuser,
    output logic                   o_overflow,
    output logic                   o_tag_done,
    output logic   [ OUT_ADDR_W:0] o_level
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;
  localparam int LEVEL_W = OUT_ADDR_W + 1;
  localparam int PF_IDX_W = $clog2(PF_DEPTH);
  localparam int PF_CNT_W = PF_IDX_W + 1;
  localparam int TUSER_PAD_W = M_TUSER_W - (TUSER_GAP_BIT + 1);

  typedef struct packed {
    logic gap;
    logic lock;
    order_t order;
    symcnt_t count;
    logic [M_TDATA_W-1:0] llr;
  } word_t;

  // Write side
  logic full;
  logic arrive;
  logic accept;
  logic drop;
  logic word_clk;
  word_t word_r;
  logic wr_pend_r;
  logic gap_pend_r;
  logic overflow_r;
  logic tag_done_r;
  logic [PTR_W-1:0] wptr_r;

  // Read side
  logic [PTR_W-1:0] rptr_r;
  logic [PTR_W-1:0] ram_used;
  logic ram_empty;
  logic pf_room;
  logic ram_re;
  logic ram_we;
  logic ram_ce;
  logic [ADDR_W-1:0] ram_addr;
  word_t ram_rdata;
  logic rd_busy_r;

  logic pf_push;
  logic pf_pop;
  logic [PF_IDX_W-1:0] pf_wptr_r;
  logic [PF_IDX_W-1:0] pf_rptr_r;
  logic [PF_CNT_W-1:0] pf_count_r;
  logic [PF_DEPTH-1:0] pf_clk;
  word_t pf_word[PF_DEPTH];

  logic out_clk;
  word_t out_word_r;
  logic tvalid_r;
  logic handshake;
  logic [LEVEL_W-1:0] level_r;

  // Check the parameters
  localparam bit WORD_OK = $bits(word_t) == OUT_WORD_W;
  localparam bit DEPTH_OK = DEPTH == 2 ** ADDR_W && DEPTH <= OUT_DEPTH;
  localparam bit PF_OK = PF_DEPTH >= 2 && PF_DEPTH == 2 ** PF_IDX_W;

  if (!(WORD_OK && DEPTH_OK && PF_OK)) begin : g_bad_param
    $error("hd_out: DEPTH and PF_DEPTH must be powers of two");
  end

  // Accept or drop the arriving symbol
  assign full   = level_r == LEVEL_W'(DEPTH);
  assign arrive = i_valid && i_en && !i_srst;
  assign accept = arrive && !full;
  assign drop   = arrive && full;

  // Capture the arriving symbol
  hd_clock_gate u_word_gate (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (word_clk)
  );

  always_ff @(posedge word_clk) begin
    word_r.gap   <= gap_pend_r;
    word_r.lock  <= i_lock;
    word_r.order <= i_order;
    word_r.count <= i_meta.count;
    word_r.llr   <= i_llr;
  end

  // Track the pending write and the gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      wr_pend_r  <= 1'b0;
      gap_pend_r <= 1'b0;
      overflow_r <= 1'b0;
      tag_done_r <= 1'b0;
    end else begin
      wr_pend_r  <= accept;
      overflow_r <= drop;
      tag_done_r <= arrive && i_meta.tag;
      if (drop) begin
        gap_pend_r <= 1'b1;
      end else if (accept) begin
        gap_pend_r <= 1'b0;
      end
    end
  end

  // Give the RAM port to the write first
  assign ram_used = wptr_r - rptr_r;
  assign ram_empty = wptr_r == rptr_r;
  assign pf_room = (PF_CNT_W'(rd_busy_r) + pf_count_r) < PF_CNT_W'(PF_DEPTH);
  assign ram_we = wr_pend_r && !i_srst;
  assign ram_re = !wr_pend_r && !ram_empty && pf_room && !i_srst;
  assign ram_ce = ram_we || ram_re;
  assign ram_addr = ram_we ? wptr_r[ADDR_W-1:0] : rptr_r[ADDR_W-1:0];

  hd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(OUT_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(word_r),
      .o_rdata(ram_rdata)
  );

  // Advance the RAM pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      wptr_r <= '0;
      rptr_r <= '0;
      rd_busy_r <= 1'b0;
    end else begin
      if (ram_we) begin
        wptr_r <= wptr_r + PTR_W'(1);
      end
      if (ram_re) begin
        rptr_r <= rptr_r + PTR_W'(1);
      end
      rd_busy_r <= ram_re;
    end
  end

  // Fill the prefetch FIFO from the RAM
  assign pf_push = rd_busy_r && !i_srst;
  assign pf_pop  = (pf_count_r != '0) && (!tvalid_r || i_tready) && !i_srst;

  for (genvar e = 0; e < PF_DEPTH; e++) begin : g_pf
    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     ((pf_push & (pf_wptr_r == PF_IDX_W'(e))) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (pf_clk[e])
    );

    word_t entry_r;

    always_ff @(posedge pf_clk[e]) begin
      entry_r <= ram_rdata;
    end

    assign pf_word[e] = entry_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      pf_wptr_r  <= '0;
      pf_rptr_r  <= '0;
      pf_count_r <= '0;
    end else begin
      if (pf_push) begin
        pf_wptr_r <= pf_wptr_r + PF_IDX_W'(1);
      end
      if (pf_pop) begin
        pf_rptr_r <= pf_rptr_r + PF_IDX_W'(1);
      end
      pf_count_r <= pf_count_r + PF_CNT_W'(pf_push) - PF_CNT_W'(pf_pop);
    end
  end

  // Load the output register, cleared in reset so that TUSER leaves it known
  // A software reset does not touch the valid beat, so an offered beat waits for its handshake.
  hd_clock_gate u_out_gate (
      .i_clk    (i_clk),
      .i_en     (pf_pop | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_word_r <= i_rst_n ? pf_word[pf_rptr_r] : '0;
  end

  assign handshake = tvalid_r && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
    end else if (pf_pop) begin
      tvalid_r <= 1'b1;
    end else if (i_tready) begin
      tvalid_r <= 1'b0;
    end
  end

  // Count the symbols held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else if (i_srst) begin
      level_r <= LEVEL_W'(tvalid_r && !i_tready);
    end else begin
      level_r <= level_r + LEVEL_W'(accept) - LEVEL_W'(handshake);
    end
  end

  // Drive the outputs
  // TVALID is masked by the hard reset itself to drop in the reset cycle.
  assign o_tvalid = tvalid_r && i_rst_n;
  assign o_tdata = out_word_r.llr;
  assign o_tuser = {
    TUSER_PAD_W'(0), out_word_r.gap, out_word_r.lock, out_word_r.order, out_word_r.count
  };
  assign o_overflow = overflow_r;
  assign o_tag_done = tag_done_r;
  assign o_level = level_r;

`ifndef SYNTHESIS
  logic drop_seen_r;
  logic stall_r;
  logic gap_pend_last_r;
  logic drop_last_r;
  logic [M_TDATA_W-1:0] tdata_last_r;
  logic [M_TUSER_W-1:0] tuser_last_r;

  // Track the previous cycle for the checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_seen_r <= 1'b0;
      stall_r <= 1'b0;
      gap_pend_last_r <= 1'b0;
      drop_last_r <= 1'b0;
    end else begin
      drop_seen_r <= drop_seen_r || drop;
      stall_r <= o_tvalid && !i_tready;
      gap_pend_last_r <= gap_pend_r;
      drop_last_r <= drop;
    end
    tdata_last_r <= o_tdata;
    tuser_last_r <= o_tuser;
  end

  // Check the stream rules
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r -> o_tvalid);

  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stall_r -> (o_tdata == tdata_last_r && o_tuser == tuser_last_r));

  a_tuser_pad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tuser[M_TUSER_W-1:TUSER_GAP_BIT+1] == '0);

  // Bound the prefetch FIFO
  a_pf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (PF_CNT_W'(rd_busy_r) + pf_count_r) <= PF_CNT_W'(PF_DEPTH));

  a_pf_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_push -> (pf_count_r < PF_CNT_W'(PF_DEPTH)));

  a_pf_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_pop -> (pf_count_r != '0));

  // Match the RAM pointers to the level
  a_ram_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_used <= PTR_W'(DEPTH) && level_r <= LEVEL_W'(DEPTH));

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_r == LEVEL_W'(ram_used) + LEVEL_W'(wr_pend_r) + LEVEL_W'(rd_busy_r)
      + LEVEL_W'(pf_count_r) + LEVEL_W'(tvalid_r));

  a_read_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_re -> !ram_empty);

  // Give the write priority
  a_write_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_pend_r && !i_srst) -> (ram_ce && ram_we && !ram_re));

  // Accept symbols only while enabled
  a_valid_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid -> i_en);

  // Hold the write side while disabled
  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(word_r));

  // Flag a gap only after a drop
  a_gap_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gap_pend_r && !gap_pend_last_r) -> drop_last_r);

  a_gap_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tvalid && o_tuser[TUSER_GAP_BIT]) -> drop_seen_r);
`endif

endmodule
