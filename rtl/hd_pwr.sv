// Clock enables

module hd_pwr
  import hd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cfg_pwr_t                        i_cfg,
    input  logic                            i_idle,
    output logic                            o_en_timing,
    output logic                            o_en_feq,
    output logic                            o_en_adapt,
    output logic                            o_en_carrier,
    output logic                            o_en_slicer,
    output logic                            o_en_out,
    output logic     [NPATH-1:0][NBANK-1:0] o_bank_en
);

  logic unit_en_r;
  logic [NPATH-1:0][NBANK-1:0] bank_en_r;

  // Register the unit and bank enables
  // Every enable is forced high in reset so that resets reach flops behind closed gates.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_en_r <= 1'b1;
      bank_en_r <= '1;
    end else begin
      unit_en_r <= 1'b1;
      bank_en_r <= '1;
    end
  end

  // Keep every unit on until idle mode drains the pipelines first. The valid chains of the
  // symbol-rate units run ungated, so an enable dropped in mid-pipeline loses symbols in flight.
  logic unused_idle;
  assign unused_idle = i_idle;

  assign o_en_timing = unit_en_r;
  assign o_en_feq = unit_en_r;
  assign o_en_adapt = unit_en_r;
  assign o_en_carrier = unit_en_r;
  assign o_en_slicer = unit_en_r;
  assign o_en_out = unit_en_r;
  assign o_bank_en = bank_en_r;

  a_bank_all_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_en_r == '1);

  a_units_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_en_r);

endmodule
