// Carrier slot store

module hd_carrier_slot
  import hd_pkg::*;
#(
    parameter int SLOT_DEPTH = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  logic                   i_en,
    input  logic                   i_slot_start,
    input  symcnt_t                i_slot_count,
    input  logic                   i_fd_mode,
    input  car_set_e               i_car_set,
    input  car_fe_ctl_t            i_fe_ctl,
    input  logic                   i_restart,
    input  logic        [NPOL-1:0] i_restart_keep,
    input  logic                   i_valid,
    input  symcnt_t                i_count,
    output logic                   o_mode,
    output logic                   o_restart,
    output logic        [NPOL-1:0] o_keep,
    output car_set_e               o_set,
    output car_fe_ctl_t            o_fe_ctl
);

  localparam int PTR_W = $clog2(SLOT_DEPTH);

  logic clk_slot;
  logic due_r;
  logic [PTR_W-1:0] due_ptr_r;
  logic [SLOT_DEPTH-1:0] mode_r;
  logic [SLOT_DEPTH-1:0] restart_r;
  logic [NPOL-1:0] keep_r[SLOT_DEPTH];
  car_set_e set_r[SLOT_DEPTH];
  car_fe_ctl_t fe_ctl_r[SLOT_DEPTH];
  logic [PTR_W-1:0] slot_ptr;
  logic [PTR_W-1:0] symbol_ptr;

  assign slot_ptr   = i_slot_count[PTR_W-1:0];
  assign symbol_ptr = i_count[PTR_W-1:0];

  hd_clock_gate u_gate_slot (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_slot_start | due_r)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_slot)
  );

  // Take the restart with the slot start for the next symbol, and sample the mode, the gain set and
  // the estimator control one cycle later, when a commit of that slot is visible
  always_ff @(posedge clk_slot) begin
    if (!i_rst_n) begin
      due_r <= 1'b0;
      due_ptr_r <= '0;
      mode_r <= '0;
      restart_r <= '0;
      for (int s = 0; s < SLOT_DEPTH; s++) begin
        keep_r[s] <= '0;
        set_r[s] <= CAR_SET_HOST;
        fe_ctl_r[s] <= '0;
      end
    end else begin
      due_r <= i_slot_start;
      if (i_slot_start) begin
        due_ptr_r <= slot_ptr;
        restart_r[slot_ptr+1'b1] <= i_restart;
        keep_r[slot_ptr+1'b1] <= i_restart_keep & {NPOL{i_restart}};
      end
      if (due_r) begin
        mode_r[due_ptr_r] <= i_fd_mode;
        set_r[due_ptr_r] <= i_car_set;
        fe_ctl_r[due_ptr_r] <= i_fe_ctl;
      end
    end
  end

  // Only the low bits of the count index the store
  logic unused_count;

  assign unused_count = ^i_slot_count[CNT_W-1:8];

  // Look up the arriving symbol
  assign o_mode       = mode_r[symbol_ptr];
  assign o_restart    = restart_r[symbol_ptr];
  assign o_keep       = keep_r[symbol_ptr];
  assign o_set        = set_r[symbol_ptr];
  assign o_fe_ctl     = fe_ctl_r[symbol_ptr];

`ifndef SYNTHESIS
  // Count of the symbol each entry was written for
  logic [7:0] mode_count_r[SLOT_DEPTH];
  logic [7:0] restart_count_r[SLOT_DEPTH];
  logic [SLOT_DEPTH-1:0] restart_written_r;
  logic [7:0] due_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_written_r <= '0;
    end else begin
      if (i_slot_start) begin
        due_count_r <= i_slot_count[7:0];
        restart_count_r[slot_ptr+1'b1] <= i_slot_count[7:0] + 8'd1;
        restart_written_r[slot_ptr+1'b1] <= 1'b1;
      end
      if (due_r) begin
        mode_count_r[due_ptr_r] <= due_count_r;
      end
    end
  end

  // A symbol takes the mode, gain set, estimator control and restart of its own slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> mode_count_r[symbol_ptr] == i_count[7:0])
  else $error("hd_carrier_slot: slot settings not from the slot of symbol %0d", i_count);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && restart_written_r[symbol_ptr]) |-> restart_count_r[symbol_ptr] == i_count[7:0])
  else $error("hd_carrier_slot: restart not from the slot before symbol %0d", i_count);
`endif

endmodule
