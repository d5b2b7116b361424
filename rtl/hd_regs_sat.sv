// Saturation counters

module hd_regs_sat
  import hd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [        NSAT-1:0] i_event,
    input  logic [        NSAT-1:0] i_clear,
    input  logic                    i_read,
    input  logic [$clog2(NSAT)-1:0] i_index,
    output logic [       CNT_W-1:0] o_count,
    output logic [        NSAT-1:0] o_nonzero
);

  // Each counter keeps its own low bits and a carry into its high bits. One shared incrementer
  // moves the carries into the high bits, visiting the counters in turn in every cycle without a
  // host read. A host read takes the same multiplexer and adds a pending carry on the way out.
  localparam int INDEX_W = $clog2(NSAT);
  localparam int LOW_W = 7;
  localparam int HIGH_W = CNT_W - LOW_W;

  // Counters of polarization V and of paths HV, VH, VV exist in the large build only
  function automatic logic [NSAT-1:0] present_mask();
    logic [NSAT-1:0] mask;
    mask = '1;
    if (NPOL == 1) begin
      mask[SAT_IN_GAP_V] = 1'b0;
      mask[SAT_FRONT_DC_V] = 1'b0;
      mask[SAT_FRONT_IQ_V] = 1'b0;
      mask[SAT_FRONT_AGC_V] = 1'b0;
      mask[SAT_FARROW_V] = 1'b0;
      mask[SAT_FEQ_V] = 1'b0;
      mask[SAT_TAP_HV] = 1'b0;
      mask[SAT_TAP_VH] = 1'b0;
      mask[SAT_TAP_VV] = 1'b0;
      mask[SAT_ERR_V] = 1'b0;
      mask[SAT_CAR_ROT_V] = 1'b0;
      mask[SAT_CAR_LOOP_V] = 1'b0;
      mask[SAT_LLR_V] = 1'b0;
      mask[SAT_ACQ_METRIC_V] = 1'b0;
      mask[SAT_MER_V] = 1'b0;
      mask[OVF_OUT_V] = 1'b0;
      mask[SAT_DEC_ERR_V] = 1'b0;
      mask[SAT_UPD_ERR_V] = 1'b0;
      mask[SAT_CAR_FD_V] = 1'b0;
      mask[SAT_DFE_V] = 1'b0;
      mask[SAT_DFE_TAP_V] = 1'b0;
      mask[DFE_GUARD_V] = 1'b0;
      mask[SAT_CAR_FE_V] = 1'b0;
    end
    return mask;
  endfunction

  localparam logic [NSAT-1:0] SAT_PRESENT = present_mask();

  // Counter state
  logic [NSAT-1:0][LOW_W-1:0] low;
  logic [NSAT-1:0][HIGH_W-1:0] high;
  logic [NSAT-1:0] carry;
  logic [INDEX_W-1:0] visit_r;
  logic [INDEX_W-1:0] pick;
  logic [HIGH_W-1:0] high_sum;
  logic high_full;
  logic [NSAT-1:0] settle;

  // Pick the counter of the host read, otherwise the one visited
  assign pick = i_read ? i_index : visit_r;
  assign high_sum = high[pick] + HIGH_W'(carry[pick]);
  assign high_full = &high_sum;
  assign o_count = {high_sum, low[pick]};

  always_comb begin
    settle = '0;
    if (!i_read) begin
      settle[visit_r] = carry[visit_r];
    end
  end

  // Visit every counter once in NSAT cycles without a read. Reads every other cycle stretch
  // that to 2 NSAT cycles, still less than the 2^LOW_W events between two carries.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r <= '0;
    end else if (!i_read) begin
      visit_r <= (visit_r == INDEX_W'(NSAT - 1)) ? '0 : visit_r + 1'b1;
    end
  end

  for (genvar i = 0; i < NSAT; i++) begin : g_counter
    if (SAT_PRESENT[i]) begin : g_present
      logic [LOW_W-1:0] low_r;
      logic [HIGH_W-1:0] high_r;
      logic carry_r;
      logic full_r;
      logic nonzero_r;
      logic wrap;
      logic step;

      // Hold at the full count once the high bits are all ones
      assign wrap = &low_r;
      assign step = i_event[i] & ~(wrap & full_r);

      // Clear wins, and the event of the clear cycle is counted
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          low_r <= '0;
          high_r <= '0;
          carry_r <= 1'b0;
          full_r <= 1'b0;
          nonzero_r <= 1'b0;
        end else if (i_clear[i]) begin
          low_r <= LOW_W'(i_event[i]);
          high_r <= '0;
          carry_r <= 1'b0;
          full_r <= 1'b0;
          nonzero_r <= i_event[i];
        end else begin
          if (step) begin
            low_r <= low_r + 1'b1;
          end

          if (step && wrap) begin
            carry_r <= 1'b1;
          end else if (settle[i]) begin
            carry_r <= 1'b0;
          end

          if (settle[i]) begin
            high_r <= high_sum;
            full_r <= high_full;
          end

          nonzero_r <= nonzero_r | i_event[i];
        end
      end

      assign low[i] = low_r;
      assign high[i] = high_r;
      assign carry[i] = carry_r;
      assign o_nonzero[i] = nonzero_r;
    end else begin : g_absent
      assign low[i] = '0;
      assign high[i] = '0;
      assign carry[i] = 1'b0;
      assign o_nonzero[i] = 1'b0;
    end
  end

  // Events of absent counters are tied low at the top level
  logic unused_absent;
  assign unused_absent = ^(i_event & ~SAT_PRESENT) ^ ^(i_clear & ~SAT_PRESENT)
                       ^ ^(settle & ~SAT_PRESENT);

`ifndef SYNTHESIS
  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  a_visit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_r < INDEX_W'(NSAT));

  for (genvar i = 0; i < NSAT; i++) begin : g_check
    if (SAT_PRESENT[i]) begin : g_present
      // Reference count, kept in full width beside the split one
      logic [CNT_W-1:0] model_r;
      logic [CNT_W-1:0] value;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear[i]) begin
          model_r <= CNT_W'(i_rst_n & i_event[i]);
        end else if (i_event[i] && model_r != COUNT_MAX) begin
          model_r <= model_r + 1'b1;
        end
      end

      assign value = {
        g_counter[i].g_present.high_r + HIGH_W'(g_counter[i].g_present.carry_r),
        g_counter[i].g_present.low_r
      };

      a_value :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) value == model_r);

      a_read_value :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_read && i_index == INDEX_W'(i)) |-> o_count == model_r);

      a_one_carry :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_counter[i].g_present.wrap && i_event[i] && !i_clear[i])
        |-> !g_counter[i].g_present.carry_r);

      a_full :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_counter[i].g_present.full_r == (&g_counter[i].g_present.high_r));

      a_nonzero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nonzero[i] == (model_r != '0));
    end else begin : g_absent
      a_absent_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_read && i_index == INDEX_W'(i)) |-> o_count == '0 && !o_nonzero[i]);
    end
  end
`endif

endmodule
