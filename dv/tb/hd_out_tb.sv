// Output unit testbench

module hd_out_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  parameter int DEPTH = OUT_DEPTH;

  localparam int SINK_ON = 0;
  localparam int SINK_OFF = 1;
  localparam int SINK_RAND = 2;
  localparam int SINK_BURST = 3;

  // Generate the clock
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus controls, changed on the rising edge
  logic ctl_rst = 1'b1;
  logic ctl_srst = 1'b0;
  logic ctl_idle = 1'b0;
  logic src_on = 1'b0;
  int src_gap_min = 4;
  int src_gap_max = 8;
  int tag_pct = 3;
  int sink_mode = SINK_ON;
  int sink_pct = 50;
  int burst_on_max = 50;
  int burst_off_max = 50;

  // Unit inputs, driven on the falling edge
  logic rst_n = 1'b0;
  logic srst = 1'b0;
  logic idle = 1'b0;
  logic test_en = 1'b0;
  logic valid = 1'b0;
  llr_t [NLLR-1:0] llr;
  order_t order;
  logic lock;
  meta_t meta;
  logic tready = 1'b0;

  // Unit outputs
  logic tvalid;
  logic [M_TDATA_W-1:0] tdata;
  logic [M_TUSER_W-1:0] tuser;
  logic overflow;
  logic tag_done;
  logic [OUT_ADDR_W:0] level;

  hd_out #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_srst    (srst),
      .i_test_en (test_en),
      .i_en      (en_model),
      .i_valid   (valid),
      .i_llr     (llr),
      .i_order   (order),
      .i_lock    (lock),
      .i_meta    (meta),
      .o_tvalid  (tvalid),
      .i_tready  (tready),
      .o_tdata   (tdata),
      .o_tuser   (tuser),
      .o_overflow(overflow),
      .o_tag_done(tag_done),
      .o_level   (level)
  );

  // Drive the inputs on the falling edge
  int src_wait = 0;
  int sink_run = 0;
  logic sink_state = 1'b1;
  symcnt_t sym_count = '0;
  symcnt_t count_base = '0;

  always @(negedge clk) begin
    rst_n = !ctl_rst;
    srst = ctl_srst;
    idle = ctl_idle;
    test_en = 1'b0;

    // Generate symbols, restarting the count after either reset
    valid = 1'b0;
    if (ctl_rst || ctl_srst) begin
      sym_count = count_base;
      src_wait  = 0;
    end
    if (src_wait > 0) begin
      src_wait--;
    end
    if (src_on && !ctl_rst && !ctl_srst && !ctl_idle && en_model && src_wait == 0) begin
      valid = 1'b1;
      for (int k = 0; k < NLLR; k++) begin
        llr[k] = llr_t'($urandom);
      end
      order = order_t'($urandom_range(0, 5));
      lock = 1'($urandom);
      meta.count = sym_count;
      meta.tag = $urandom_range(0, 99) < tag_pct;
      sym_count++;
      src_wait = $urandom_range(src_gap_min, src_gap_max) - 1;
    end else begin
      for (int k = 0; k < NLLR; k++) begin
        llr[k] = llr_t'($urandom);
      end
      order = order_t'($urandom);
      lock  = 1'($urandom);
      meta  = meta_t'({$urandom, 1'($urandom)});
    end

    // Drive TREADY
    case (sink_mode)
      SINK_ON:   tready = 1'b1;
      SINK_OFF:  tready = 1'b0;
      SINK_RAND: tready = $urandom_range(0, 99) < sink_pct;
      default: begin
        if (sink_run == 0) begin
          sink_state = !sink_state;
          sink_run = sink_state ? $urandom_range(1, burst_on_max) :
              $urandom_range(1, burst_off_max);
        end
        sink_run--;
        tready = sink_state;
      end
    endcase
  end

  // Check and dump every cycle
  int fd;
  int unsigned cycle = 0;
  int unsigned max_cycles = 2000000;
  logic started = 1'b0;
  logic [OUT_ADDR_W:0] level_last = '0;
  logic idle_last = 1'b0;
  logic stall_last = 1'b0;
  logic [M_TDATA_W-1:0] tdata_last;
  logic [M_TUSER_W-1:0] tuser_last;
  logic en_model = 1'b1;
  int unsigned errors = 0;

  // Drive the unit enable as idle mode will, registered and forced on in reset
  always @(posedge clk) begin
    en_model <= (!rst_n || srst) ? 1'b1 : !idle;
  end

  always begin
    @(negedge clk);
    #1;
    cycle++;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end

    // Check the stream rules independently of the unit's assertions
    if (started) begin
      if (!rst_n && tvalid) begin
        $error("cycle %0d: TVALID high in hard reset", cycle);
        errors++;
      end
      if (rst_n && stall_last && (!tvalid || tdata != tdata_last || tuser != tuser_last)) begin
        $error("cycle %0d: offered beat changed or withdrawn", cycle);
        errors++;
      end
    end
    stall_last = rst_n && tvalid && !tready;
    tdata_last = tdata;
    tuser_last = tuser;

    // Dump the records of this cycle
    if (started) begin
      if (!rst_n) begin
        write_ints(fd, "R", {longint'(cycle)});
      end
      if (srst) begin
        $fdisplay(fd, "S %0d %0d %0d %018x %010x", cycle, tvalid, tready, tdata, tuser);
      end
      if (idle != idle_last) begin
        write_ints(fd, "D", {longint'(cycle), longint'(idle), longint'(sink_mode)});
      end
      if (valid) begin
        $fdisplay(fd, "I %0d %08x %018x %0d %0d %0d", cycle, meta.count, llr, order, lock,
                  meta.tag);
      end
      if (tvalid && tready) begin
        $fdisplay(fd, "O %0d %018x %010x", cycle, tdata, tuser);
      end
      if (overflow) begin
        write_ints(fd, "F", {longint'(cycle)});
      end
      if (tag_done) begin
        write_ints(fd, "T", {longint'(cycle)});
      end
      if (level != level_last) begin
        write_ints(fd, "L", {longint'(cycle), longint'(level)});
      end
    end
    level_last = level;
    idle_last  = idle;
  end

  // Check the clock gate
  // Flops behind a gate must sample the same values as enabled flops on the free clock.
  logic gate_en;
  logic gate_test;
  logic gate_clk;
  logic [15:0] gate_d;
  logic [15:0] gate_ref;
  logic [15:0] gate_q;
  logic [15:0] gate_next_ref;
  logic [15:0] gate_next_q;
  int unsigned gate_checks = 0;

  always_ff @(posedge clk) begin
    gate_en <= 1'($urandom);
    gate_test <= $urandom_range(0, 9) == 0;
    gate_d <= 16'($urandom);
  end

  hd_clock_gate u_gate_check (
      .i_clk    (clk),
      .i_en     (gate_en),
      .i_test_en(gate_test),
      .o_clk    (gate_clk)
  );

  always_ff @(posedge clk) begin
    if (gate_en || gate_test) begin
      gate_ref <= gate_d;
    end
    gate_next_ref <= gate_ref;
    gate_next_q   <= gate_q;
  end

  always_ff @(posedge gate_clk) begin
    gate_q <= gate_d;
  end

  always @(negedge clk) begin
    if (cycle > 4) begin
      gate_checks++;
      if (gate_q !== gate_ref || gate_next_q !== gate_next_ref) begin
        $error("cycle %0d: gated flop %04x, free-clock flop %04x", cycle, gate_q, gate_ref);
        errors++;
      end
    end
  end

  // Sequence helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic hard_reset(input int n);
    @(posedge clk);
    ctl_rst = 1'b1;
    wait_cycles(n);
    ctl_rst = 1'b0;
  endtask

  task automatic soft_reset();
    @(posedge clk);
    ctl_srst = 1'b1;
    wait_cycles(SRST_CYCLES);
    ctl_srst = 1'b0;
  endtask

  task automatic set_sink(input int mode, input int pct);
    @(posedge clk);
    sink_mode = mode;
    sink_pct  = pct;
  endtask

  task automatic wait_for_tvalid();
    int n = 0;
    while (!tvalid && n < 100000) begin
      @(posedge clk);
      n++;
    end
  endtask

  task automatic drain(input int limit);
    int n = 0;
    @(posedge clk);
    src_on = 1'b0;
    sink_mode = SINK_ON;
    while ((level != 0 || tvalid) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (level != 0 || tvalid) begin
      $error("buffer not drained after %0d cycles, level %0d", n, level);
      errors++;
    end
    $display("[tb] drained in %0d cycles", n);
  endtask

  // Phases
  task automatic phase_random(input int cycles);
    $display("[tb] phase random, %0d cycles", cycles);
    src_on = 1'b1;
    src_gap_min = 4;
    src_gap_max = 12;
    for (int t = 0; t < cycles; t += 500) begin
      set_sink($urandom_range(0, 3), $urandom_range(5, 95));
      burst_on_max  = $urandom_range(1, 200);
      burst_off_max = $urandom_range(1, 400);
      wait_cycles(500);
    end
  endtask

  task automatic phase_overflow(input int stalls);
    $display("[tb] phase overflow, %0d stalls", stalls);
    src_on = 1'b1;
    src_gap_min = 4;
    src_gap_max = 6;
    for (int s = 0; s < stalls; s++) begin
      set_sink(SINK_OFF, 0);
      wait_cycles($urandom_range(DEPTH * 4, DEPTH * 7));
      set_sink(SINK_BURST, 0);
      burst_on_max  = $urandom_range(1, 30);
      burst_off_max = $urandom_range(1, 60);
      wait_cycles($urandom_range(DEPTH, DEPTH * 3));
      set_sink(SINK_ON, 0);
      wait_cycles($urandom_range(DEPTH, DEPTH * 4));
    end
  endtask

  task automatic phase_rate(input int cycles);
    $display("[tb] phase rate, %0d cycles", cycles);
    src_on = 1'b1;
    src_gap_min = 4;
    src_gap_max = 4;
    set_sink(SINK_ON, 0);
    wait_cycles(cycles);
    set_sink(SINK_OFF, 0);
    wait_cycles(DEPTH * 4 + 200);
    set_sink(SINK_ON, 0);
    wait_cycles(DEPTH * 4);
  endtask

  task automatic phase_srst(input int rounds);
    $display("[tb] phase software reset, %0d rounds", rounds);
    for (int r = 0; r < rounds; r++) begin
      int kind = r % 4;
      src_on = 1'b1;
      src_gap_min = 4;
      src_gap_max = 10;
      set_sink(SINK_RAND, 40);
      wait_cycles($urandom_range(20, DEPTH * 2));
      case (kind)
        0: begin
          // Offer a beat and hold TREADY low through the reset
          set_sink(SINK_OFF, 0);
          wait_for_tvalid();
          wait_cycles($urandom_range(0, 40));
          soft_reset();
          wait_cycles($urandom_range(1, 30));
        end
        1: begin
          // Keep TREADY random through the reset
          set_sink(SINK_RAND, $urandom_range(5, 60));
          soft_reset();
        end
        2: begin
          // Reset a full buffer with a gap pending
          set_sink(SINK_OFF, 0);
          wait_cycles(DEPTH * 12);
          soft_reset();
          wait_cycles($urandom_range(1, 10));
        end
        default: begin
          // Reset an empty buffer
          src_on = 1'b0;
          set_sink(SINK_ON, 0);
          wait_cycles(DEPTH * 2 + 20);
          src_on = 1'b1;
          soft_reset();
        end
      endcase
      set_sink(SINK_RAND, $urandom_range(30, 100));
      wait_cycles($urandom_range(100, 2000));
    end
  endtask

  task automatic phase_hard(input int rounds);
    $display("[tb] phase hard reset, %0d rounds", rounds);
    src_on = 1'b1;
    src_gap_min = 4;
    src_gap_max = 8;
    for (int r = 0; r < rounds; r++) begin
      set_sink($urandom_range(0, 3), $urandom_range(5, 95));
      wait_cycles($urandom_range(10, DEPTH * 6));
      hard_reset($urandom_range(1, 5));
    end
  endtask

  task automatic phase_idle(input int rounds);
    $display("[tb] phase idle, %0d rounds", rounds);
    for (int r = 0; r < rounds; r++) begin
      src_on = 1'b1;
      src_gap_min = 4;
      src_gap_max = 6;
      set_sink(SINK_RAND, 10);
      wait_cycles($urandom_range(DEPTH, DEPTH * 6));
      @(posedge clk);
      sink_mode = r % 3 == 0 ? SINK_ON : (r % 3 == 1 ? SINK_OFF : SINK_RAND);
      sink_pct  = 50;
      ctl_idle  = 1'b1;
      wait_cycles(DEPTH * 4 + 100);
      ctl_idle = 1'b0;
      set_sink(SINK_RAND, 70);
      wait_cycles($urandom_range(50, 500));
    end
  endtask

  // Run the scenario
  initial begin
    string scenario;
    int seed;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    max_cycles = arg_int("max_cycles", 2000000);
    if (!$value$plusargs("count_base=%h", count_base)) count_base = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    fd = open_arg("hd_out_tb", "dump", "w", "out_dump.txt");
    $fdisplay(fd, "P depth %0d", DEPTH);
    $display("[tb] scenario %s, depth %0d", scenario, DEPTH);

    // Apply the initial hard reset
    wait_cycles(5);
    @(posedge clk);
    ctl_rst = 1'b0;
    started = 1'b1;
    @(posedge clk);
    write_ints(fd, "B", {longint'(cycle)});

    case (scenario)
      "random": phase_random(60000);
      "overflow": phase_overflow(3);
      "rate": phase_rate(20000);
      "srst": phase_srst(12);
      "hard": phase_hard(10);
      "idle": phase_idle(6);
      "mixed": begin
        for (int p = 0; p < 12; p++) begin
          case ($urandom_range(
              0, 5
          ))
            0: phase_random(5000);
            1: phase_overflow(1);
            2: phase_srst(2);
            3: phase_hard(2);
            4: phase_idle(1);
            default: phase_rate(2000);
          endcase
        end
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    drain(DEPTH * 8 + 1000);
    wait_cycles(10);
    write_ints(fd, "E", {longint'(cycle)});
    $fclose(fd);
    $display("[tb] %0d cycles, %0d gate checks, %0d errors", cycle, gate_checks, errors);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("[tb] DONE");
    $finish;
  end

endmodule
