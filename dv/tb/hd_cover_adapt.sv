// Adaptation cover points

module hd_cover_adapt
  import hd_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_restart,
    input init_mode_e i_restart_init
);

  init_mode_e mode;

  covergroup cg_restart;
    cp_mode: coverpoint mode {
      bins center = {INIT_CENTER};
      bins keep_h = {INIT_KEEP_H};
      bins keep_v = {INIT_KEEP_V};
      bins auto = {INIT_AUTO};
    }
  endgroup

  cg_restart u_restart = new();

  // Restart mode that each restart carries into the tap store
  always @(posedge i_clk) begin
    if (i_rst_n && i_restart) begin
      mode = i_restart_init;
      u_restart.sample();
    end
  end

endmodule

bind hd_adapt hd_cover_adapt u_cover_adapt (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_restart     (i_restart),
    .i_restart_init(i_restart_init)
);
