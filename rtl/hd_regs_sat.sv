// Saturation counters

module hd_regs_sat
  import hd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [NSAT-1:0]            i_event,
    input  logic [NSAT-1:0]            i_clear,
    output logic [NSAT-1:0][CNT_W-1:0] o_count,
    output logic [NSAT-1:0]            o_nonzero
);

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
    end
    return mask;
  endfunction

  localparam logic [NSAT-1:0] SAT_PRESENT = present_mask();

  for (genvar i = 0; i < NSAT; i++) begin : g_counter
    if (SAT_PRESENT[i]) begin : g_present
      logic [CNT_W-1:0] count_r;
      logic [CNT_W-1:0] count_nxt;
      logic [CNT_W:0] carry;
      logic step;
      logic nonzero_r;

      // Ripple the increment carry, whose last bit marks the full count and replaces a compare
      assign carry[0] = 1'b1;
      for (genvar b = 0; b < CNT_W; b++) begin : g_carry
        assign carry[b+1] = carry[b] & count_r[b];
      end

      // Clear wins, and the event of the clear cycle is counted
      assign step = i_event[i] & ~carry[CNT_W];
      assign count_nxt = i_clear[i] ? CNT_W'(i_event[i]) : count_r ^ ({CNT_W{step}} & carry[CNT_W-1:0]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r   <= '0;
          nonzero_r <= 1'b0;
        end else begin
          count_r   <= count_nxt;
          nonzero_r <= i_clear[i] ? i_event[i] : (nonzero_r | i_event[i]);
        end
      end

      assign o_count[i]   = count_r;
      assign o_nonzero[i] = nonzero_r;
    end else begin : g_absent
      assign o_count[i]   = '0;
      assign o_nonzero[i] = 1'b0;
    end
  end

  // Events of absent counters are tied low at the top level
  logic unused_absent;
  assign unused_absent = ^(i_event & ~SAT_PRESENT) ^ ^(i_clear & ~SAT_PRESENT);

`ifndef SYNTHESIS
  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  for (genvar i = 0; i < NSAT; i++) begin : g_check
    if (SAT_PRESENT[i]) begin : g_present
      // Previous cycle, kept explicitly for the checks
      logic [CNT_W-1:0] count_prev_r;
      logic step_prev_r;
      logic clear_prev_r;
      logic event_prev_r;

      always_ff @(posedge i_clk) begin
        count_prev_r <= o_count[i];
        step_prev_r  <= i_rst_n && !i_clear[i] && i_event[i] && o_count[i] != COUNT_MAX;
        clear_prev_r <= i_rst_n && i_clear[i];
        event_prev_r <= i_event[i];
      end

      a_no_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_count[i] == COUNT_MAX && !i_clear[i]) |=> (o_count[i] == COUNT_MAX));

      a_count_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        step_prev_r |-> (o_count[i] == count_prev_r + 1'b1));

      a_clear :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear_prev_r |-> (o_count[i] == CNT_W'(event_prev_r)));

      a_nonzero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nonzero[i] == (o_count[i] != '0));

      a_hold :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_clear[i] && !i_event[i]) |=> (o_count[i] == count_prev_r));
    end else begin : g_absent
      a_absent_zero :
      assert property (@(posedge i_clk) o_count[i] == '0 && !o_nonzero[i]);
    end
  end
`endif

endmodule
