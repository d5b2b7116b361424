// Bank energy and H-row comparison

module hd_adapt_energy
  import hd_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_test_en,
    input  logic                                       i_en,
    input  logic                                       i_slot_valid,
    input  logic  [      1:0]                          i_slot_phase,
    input  ctap_t [NPATH-1:0][NTAPS-1:0]               i_taps,
    output logic  [NPATH-1:0][NBANK-1:0][ENERGY_W-1:0] o_bank_energy,
    output logic                                       o_cross_larger
);

  localparam int SQ_W = 2 * TAP_W - 1;
  localparam int PHASE_W = SQ_W + 1;
  localparam int BANK_W = SQ_W + 3;

  logic clk_square;
  logic clk_acc;

  logic sq_vld_r;
  logic sq_first_r;
  logic sq_last_r;
  logic acc_vld_r;
  logic acc_last_r;
  logic acc_done;

  logic [NPATH-1:0][NBANK-1:0][PHASE_W-1:0] sq_sum_r;
  logic [NPATH-1:0][NBANK-1:0][PHASE_W-1:0] sq_carry_r;
  logic [NPATH-1:0][NBANK-1:0][BANK_W-1:0] acc_r;

  // Stage control, advanced only while the unit is enabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_vld_r  <= 1'b0;
      acc_vld_r <= 1'b0;
    end else if (i_en) begin
      sq_vld_r  <= i_slot_valid;
      acc_vld_r <= sq_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      sq_first_r <= i_slot_phase == 2'd0;
      sq_last_r  <= i_slot_phase == 2'd3;
      acc_last_r <= sq_last_r;
    end
  end

  assign acc_done = i_en & acc_vld_r & acc_last_r;

  // Stage clock gates
  hd_clock_gate u_gate_square (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_slot_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_square)
  );

  hd_clock_gate u_gate_acc (
      .i_clk    (i_clk),
      .i_en     ((i_en & sq_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_acc)
  );

  // Every row below is non-negative and every sum fits its width, so no carry-save pair wraps.
  for (genvar path = 0; path < NPATH; path++) begin : g_path
    for (genvar bank = 0; bank < NBANK; bank++) begin : g_bank
      ctap_t tap;
      logic [PHASE_W-1:0] sum;
      logic [PHASE_W-1:0] carry;
      logic [BANK_W-1:0] acc_sum;
      logic [BANK_W-1:0] acc_carry;

      // Square the tap the filter reads in this phase
      assign tap = i_taps[path][FOLD*bank+int'(i_slot_phase)];

      hd_adapt_square #(
          .W      (TAP_W),
          .N_VALUE(2),
          .SUM_W  (PHASE_W)
      ) u_square (
          .i_values({tap.re, tap.im}),
          .i_offset('0),
          .o_sum   (sum),
          .o_carry (carry)
      );

      always_ff @(posedge clk_square) begin
        sq_sum_r[path][bank]   <= sum;
        sq_carry_r[path][bank] <= carry;
      end

      // Accumulate the four phases
      hd_adapt_csa #(
          .N_ROW   (3),
          .W       (BANK_W),
          .ROW_MASK({{BANK_W{1'b1}}, {2{BANK_W'({PHASE_W{1'b1}})}}})
      ) u_acc (
          .i_rows({
            sq_first_r ? BANK_W'(0) : acc_r[path][bank],
            BANK_W'(sq_sum_r[path][bank]),
            BANK_W'(sq_carry_r[path][bank])
          }),
          .o_sum(acc_sum),
          .o_carry(acc_carry)
      );

      always_ff @(posedge clk_acc) begin
        acc_r[path][bank] <= acc_sum + acc_carry;
      end

      // Publish the energy of the slot
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          o_bank_energy[path][bank] <= '0;
        end else if (acc_done) begin
          o_bank_energy[path][bank] <= ENERGY_W'(acc_r[path][bank] >> ENERGY_SHIFT);
        end
      end
    end
  end

  // Compare the H row, HH against HV, from the bank sums of a whole slot
  if (NPATH > 1) begin : g_compare
    localparam int ROW_W = BANK_W + BANK_IDX_W;
    localparam int DIFF_W = ROW_W + 1;
    localparam int PATH_HH = 0;
    localparam int PATH_HV = 1;

    logic clk_row;
    logic row_vld_r;
    logic cross_larger_r;
    logic [1:0][ROW_W-1:0] row_sum_r;
    logic [1:0][ROW_W-1:0] row_carry_r;
    logic [DIFF_W-1:0] diff_sum;
    logic [DIFF_W-1:0] diff_carry;
    logic [DIFF_W-1:0] diff;

    hd_clock_gate u_gate_row (
        .i_clk    (i_clk),
        .i_en     (acc_done | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_row)
    );

    for (genvar row = 0; row < 2; row++) begin : g_row
      logic [NBANK-1:0][ROW_W-1:0] terms;
      logic [ROW_W-1:0] sum;
      logic [ROW_W-1:0] carry;

      always_comb begin
        for (int bank = 0; bank < NBANK; bank++) begin
          terms[bank] = ROW_W'(acc_r[row==0?PATH_HH : PATH_HV][bank]);
        end
      end

      hd_adapt_csa #(
          .N_ROW   (NBANK),
          .W       (ROW_W),
          .ROW_MASK({NBANK{ROW_W'({BANK_W{1'b1}})}})
      ) u_csa (
          .i_rows (terms),
          .o_sum  (sum),
          .o_carry(carry)
      );

      always_ff @(posedge clk_row) begin
        row_sum_r[row]   <= sum;
        row_carry_r[row] <= carry;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_vld_r <= 1'b0;
      end else if (i_en) begin
        row_vld_r <= acc_vld_r & acc_last_r;
      end
    end

    // HH minus HV is negative when the cross path is larger, equal energies keep the H row
    hd_adapt_csa #(
        .N_ROW   (4),
        .W       (DIFF_W),
        .CONSTANT(DIFF_W'(2))
    ) u_diff (
        .i_rows({
          DIFF_W'(row_sum_r[0]),
          DIFF_W'(row_carry_r[0]),
          ~DIFF_W'(row_sum_r[1]),
          ~DIFF_W'(row_carry_r[1])
        }),
        .o_sum(diff_sum),
        .o_carry(diff_carry)
    );

    assign diff = diff_sum + diff_carry;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cross_larger_r <= 1'b0;
      end else if (i_en && row_vld_r) begin
        cross_larger_r <= diff[DIFF_W-1];
      end
    end

    assign o_cross_larger = cross_larger_r;
  end else begin : g_no_compare
    assign o_cross_larger = 1'b0;
  end

`ifndef SYNTHESIS
  // Assertions
  logic valid_seen_r;
  logic [1:0] phase_seen_r;

  always_ff @(posedge i_clk) begin
    valid_seen_r <= i_slot_valid;
    phase_seen_r <= i_slot_phase;
  end

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_valid && valid_seen_r |-> i_slot_phase == phase_seen_r + 2'd1);

  a_slot_from_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_valid && !valid_seen_r |-> i_slot_phase == 2'd0);
`endif

endmodule
