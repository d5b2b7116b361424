// Bank energy walk and restart row choice

module hd_adapt_energy
  import hd_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_test_en,
    input  logic                                               i_en,
    input  logic                                               i_slot_valid,
    input  logic  [              1:0]                          i_slot_phase,
    input  logic  [ENERGY_WALK_W-1:0]                          i_walk,
    input  ctap_t [        NPATH-1:0][NBANK-1:0]               i_phase_taps,
    output logic  [        NPATH-1:0][NBANK-1:0][ENERGY_W-1:0] o_bank_energy,
    output logic                                               o_keep_v
);

  localparam int SQ_W = 2 * TAP_W - 1;
  localparam int PHASE_W = SQ_W + 1;
  localparam int BANK_W = SQ_W + 3;
  localparam int NWALK = NPATH * NBANK;
  localparam int TAP_PAIR_W = 2 * TAP_W;

  logic clk_tap;
  logic clk_square;
  logic clk_acc;

  logic tap_vld_r;
  logic tap_first_r;
  logic tap_last_r;
  logic [ENERGY_WALK_W-1:0] tap_walk_r;
  ctap_t tap_r;

  logic sq_vld_r;
  logic sq_first_r;
  logic sq_last_r;
  logic [ENERGY_WALK_W-1:0] sq_walk_r;
  logic [PHASE_W-1:0] sq_sum_nxt;
  logic [PHASE_W-1:0] sq_carry_nxt;
  logic [PHASE_W-1:0] sq_sum_r;
  logic [PHASE_W-1:0] sq_carry_r;

  logic [BANK_W-1:0] acc_sum;
  logic [BANK_W-1:0] acc_carry;
  logic [BANK_W-1:0] acc_total;
  logic [BANK_W-1:0] acc_r;
  logic publish;
  logic [ENERGY_W-1:0] energy_bus;

  ctap_t [NWALK-1:0] flat_taps;
  logic [NWALK-1:0] tap_hot;
  logic [TAP_PAIR_W-1:0] tap_pick;

  // Stage control, advanced only while the unit is enabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_vld_r <= 1'b0;
      sq_vld_r  <= 1'b0;
    end else if (i_en) begin
      tap_vld_r <= i_slot_valid;
      sq_vld_r  <= tap_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      tap_first_r <= i_slot_phase == 2'd0;
      tap_last_r  <= i_slot_phase == 2'd3;
      tap_walk_r  <= i_walk;
      sq_first_r  <= tap_first_r;
      sq_last_r   <= tap_last_r;
      sq_walk_r   <= tap_walk_r;
    end
  end

  assign publish = i_en & sq_vld_r & sq_last_r;

  // Stage clock gates
  hd_clock_gate u_gate_tap (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_slot_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_tap)
  );

  hd_clock_gate u_gate_square (
      .i_clk    (i_clk),
      .i_en     ((i_en & tap_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_square)
  );

  hd_clock_gate u_gate_acc (
      .i_clk    (i_clk),
      .i_en     ((i_en & sq_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_acc)
  );

  // Take the tap of the walked bank that the filter reads in this phase
  // The filter's own phase selection supplies one tap per bank, so only the bank is chosen here. The
  // selection is a one-hot AND-OR, which maps to about half the cells of an indexed mux tree.
  assign flat_taps = i_phase_taps;

  always_comb begin
    tap_hot = '0;
    tap_hot[i_walk] = 1'b1;
    tap_pick = '0;
    for (int i = 0; i < NWALK; i++) begin
      tap_pick = tap_pick | (flat_taps[i] & {TAP_PAIR_W{tap_hot[i]}});
    end
  end

  always_ff @(posedge clk_tap) begin
    tap_r <= tap_pick;
  end

  // Square the tap
  hd_adapt_square #(
      .W      (TAP_W),
      .N_VALUE(2),
      .SUM_W  (PHASE_W)
  ) u_square (
      .i_values({tap_r.re, tap_r.im}),
      .i_offset('0),
      .o_sum   (sq_sum_nxt),
      .o_carry (sq_carry_nxt)
  );

  always_ff @(posedge clk_square) begin
    sq_sum_r   <= sq_sum_nxt;
    sq_carry_r <= sq_carry_nxt;
  end

  // Sum the four phases of the bank
  // Every row is non-negative and the bank sum is below 2^37, so no carry-save pair wraps.
  hd_csa #(
      .N_ROW   (3),
      .W       (BANK_W),
      .ROW_MASK({{BANK_W{1'b1}}, {2{BANK_W'({PHASE_W{1'b1}})}}})
  ) u_acc (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   ({sq_first_r ? BANK_W'(0) : acc_r, BANK_W'(sq_sum_r), BANK_W'(sq_carry_r)}),
      .o_sum    (acc_sum),
      .o_carry  (acc_carry)
  );

  assign acc_total = acc_sum + acc_carry;

  always_ff @(posedge clk_acc) begin
    acc_r <= acc_total;
  end

  // Publish the bank at the end of its walk
  // Reset loads zero through the shared bus with every bank gate open, so no bank flop needs a
  // reset gate of its own.
  assign energy_bus = i_rst_n ? ENERGY_W'(acc_total >> ENERGY_SHIFT) : '0;

  for (genvar path = 0; path < NPATH; path++) begin : g_path
    for (genvar bank = 0; bank < NBANK; bank++) begin : g_bank
      localparam logic [ENERGY_WALK_W-1:0] WALK = ENERGY_WALK_W'(NBANK * path + bank);

      logic clk_bank;
      logic [ENERGY_W-1:0] energy_r;

      hd_clock_gate u_gate_bank (
          .i_clk    (i_clk),
          .i_en     ((publish & (sq_walk_r == WALK)) | ~i_rst_n),
          .i_test_en(i_test_en),
          .o_clk    (clk_bank)
      );

      always_ff @(posedge clk_bank) begin
        energy_r <= energy_bus;
      end

      assign o_bank_energy[path][bank] = energy_r;
    end
  end

  // Weigh the input ports over one whole pass for the restart row choice
  if (NPATH > 1) begin : g_choice
    localparam int DIFF_W = ENERGY_W + ENERGY_WALK_W + 1;
    localparam int PORT_BIT = BANK_IDX_W;

    logic clk_diff;
    logic diff_vld_r;
    logic diff_first_r;
    logic diff_last_r;
    logic diff_port_v_r;
    logic [DIFF_W-1:0] energy_ext;
    logic [DIFF_W-1:0] diff_nxt;
    logic [DIFF_W-1:0] diff_r;
    logic keep_v_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        diff_vld_r <= 1'b0;
      end else if (i_en) begin
        diff_vld_r <= publish;
      end
    end

    always_ff @(posedge i_clk) begin
      if (publish) begin
        diff_first_r  <= sq_walk_r == '0;
        diff_last_r   <= sq_walk_r == ENERGY_WALK_W'(NWALK - 1);
        diff_port_v_r <= sq_walk_r[PORT_BIT];
      end
    end

    // Add the banks of input H and subtract those of input V, from the bank just published
    assign energy_ext = DIFF_W'(acc_r >> ENERGY_SHIFT);
    assign diff_nxt = (diff_first_r ? '0 : diff_r) + (energy_ext ^ {DIFF_W{diff_port_v_r}}) +
        DIFF_W'(diff_port_v_r);

    hd_clock_gate u_gate_diff (
        .i_clk    (i_clk),
        .i_en     ((i_en & diff_vld_r) | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_diff)
    );

    always_ff @(posedge clk_diff) begin
      diff_r <= diff_nxt;
    end

    // Keep the V row when input V carried more energy over the pass, ties keep H
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        keep_v_r <= 1'b0;
      end else if (i_en && diff_vld_r && diff_last_r) begin
        keep_v_r <= diff_nxt[DIFF_W-1];
      end
    end

    assign o_keep_v = keep_v_r;
  end else begin : g_no_choice
    assign o_keep_v = 1'b0;
  end

`ifndef SYNTHESIS
  // Assertions
  logic valid_seen_r;
  logic [1:0] phase_seen_r;
  logic [ENERGY_WALK_W-1:0] walk_seen_r;

  always_ff @(posedge i_clk) begin
    valid_seen_r <= i_slot_valid;
    phase_seen_r <= i_slot_phase;
    walk_seen_r  <= i_walk;
  end

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_valid && valid_seen_r |-> i_slot_phase == phase_seen_r + 2'd1);

  a_slot_from_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_valid && !valid_seen_r |-> i_slot_phase == 2'd0);

  // The walked bank holds for the four phases of a slot
  a_walk_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_valid && i_slot_phase != 2'd0 |-> i_walk == walk_seen_r);
`endif

endmodule
