// Shadow and committed register words

module hd_regs_shadow
  import hd_pkg::*;
#(
    parameter int NREG = 1,
    parameter reg_entry_t [NREG-1:0] TABLE = '0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_decide,
    input  logic [APB_ADDR_W-1:0]       i_addr,
    input  logic                        i_write,
    input  logic [          31:0]       i_wdata,
    input  logic [           3:0]       i_wstrb,
    input  logic                        i_apply,
    output logic                        o_hit,
    output logic [          31:0]       o_rdata,
    output logic [      NREG-1:0][31:0] o_words
);

  // Address decode
  logic [NREG-1:0] select;

  for (genvar r = 0; r < NREG; r++) begin : g_select
    assign select[r] = (i_addr == TABLE[r].offset);
  end

  assign o_hit = |select;

  // Keep the decode of the setup phase for the write of the access phase, so the write enables
  // come from flops. The address does not change between the two phases.
  logic [NREG-1:0] select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
    end else if (i_decide) begin
      select_r <= select;
    end
  end

  // Shadow and committed words
  logic [NREG-1:0][31:0] shadow_r;
  logic [NREG-1:0][31:0] shadow_nxt;
  logic [NREG-1:0][31:0] committed_r;

  // Read the addressed shadow
  always_comb begin
    o_rdata = '0;
    for (int r = 0; r < NREG; r++) begin
      o_rdata = o_rdata | (shadow_r[r] & {32{select[r]}});
    end
  end

  // Write the strobed bytes, keeping only the bits of the fields
  always_comb begin
    shadow_nxt = shadow_r;
    for (int r = 0; r < NREG; r++) begin
      for (int b = 0; b < 4; b++) begin
        if (i_write && select_r[r] && i_wstrb[b]) begin
          shadow_nxt[r][8*b+:8] = i_wdata[8*b+:8] & TABLE[r].mask[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NREG; r++) begin
        shadow_r[r] <= TABLE[r].reset;
      end
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // Committed set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NREG; r++) begin
        committed_r[r] <= TABLE[r].reset;
      end
    end else if (i_apply) begin
      committed_r <= shadow_r;
    end
  end

  assign o_words = committed_r;

`ifndef SYNTHESIS
  // Reset state, writes and bits outside the fields
  logic [NREG-1:0][31:0] reset_words;
  logic [NREG-1:0][31:0] field_bits;

  for (genvar r = 0; r < NREG; r++) begin : g_table
    assign reset_words[r] = TABLE[r].reset;
    assign field_bits[r]  = TABLE[r].mask;
  end

  a_write_only_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && |select_r) |=> $stable(
      shadow_r
  ));

  a_committed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply |=> $stable(committed_r));

  a_reset_state :
  assert property (@(posedge i_clk) !i_rst_n |=> (shadow_r == reset_words && committed_r == reset_words));

  a_field_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (committed_r & ~field_bits) == '0);

  a_write_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> select_r == select);

  a_one_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select));
`endif

endmodule
