// QAM transmitter model

module hd_tx_bfm #(
    parameter int POL = 0,
    parameter int SPAN = 8,
    parameter int OVERSAMPLE = 64,
    parameter int RING = 256
) (
    input  logic i_clk,
    input  logic i_run,
    input  real  i_time,
    output real  o_re,
    output real  o_im
);

  localparam int PULSE_LEN = 2 * SPAN * OVERSAMPLE + 1;
  localparam int MODE_DATA = 0;
  localparam int MODE_IDLE = 1;
  localparam int MODE_MISSING = 2;

  // Randomizer seeds of H and V differ, so that the two polarizations carry independent data
  localparam int PN_SEED_H = 1;
  localparam int PN_SEED_V = 'h5A5A5;

  // Settings
  int order = 0;
  int mode = MODE_DATA;
  int pn_length = 23;
  int pn_period = 0;
  int pn_seed = (POL == 0) ? PN_SEED_H : PN_SEED_V;
  longint iid_from = -1;
  int trib_missing = 0;
  int trib_idle = 0;
  int trib_period = 15;
  real rolloff = 0.2;
  real gain = 1.0;
  string symbol_file = "";

  // Pulse on a grid of OVERSAMPLE points per symbol, centred at index SPAN*OVERSAMPLE
  real pulse_re[PULSE_LEN];
  real pulse_im[PULSE_LEN];

  // Symbols not yet consumed
  real symbol_re[RING];
  real symbol_im[RING];
  longint next_index = 0;
  longint pn_count = 0;
  logic [31:0] pn_state = 32'h1;
  logic [6:0] trib_state[12];
  int trib_count = 0;
  int symbol_fd = 0;

  initial begin
    string name;
    string prefix;
    prefix = (POL == 0) ? "h" : "v";
    void'($value$plusargs("order=%d", order));
    void'($value$plusargs("pn_length=%d", pn_length));
    void'($value$plusargs("pn_period=%d", pn_period));
    void'($value$plusargs("rolloff=%f", rolloff));
    void'($value$plusargs({"tx_mode_", prefix, "=%d"}, mode));
    void'($value$plusargs({"tx_gain_", prefix, "=%f"}, gain));
    void'($value$plusargs({"pn_seed_", prefix, "=%d"}, pn_seed));
    void'($value$plusargs("iid_from=%d", iid_from));
    void'($value$plusargs({"trib_missing_", prefix, "=%h"}, trib_missing));
    void'($value$plusargs({"trib_idle_", prefix, "=%h"}, trib_idle));
    void'($value$plusargs("trib_period=%d", trib_period));
    if (pn_seed == 0) pn_seed = 1;
    pn_state = pn_seed;
    reset_tributaries();
    make_rrc(rolloff);
    if ($value$plusargs("pulse=%s", name)) load_pulse(name);
    if ($value$plusargs("outdir=%s", name)) begin
      symbol_file = {name, "/tx_", prefix, ".txt"};
      symbol_fd   = $fopen(symbol_file, "w");
    end
    for (int i = 0; i < RING; i++) begin
      symbol_re[i] = 0.0;
      symbol_im[i] = 0.0;
    end
  end

  // Root-raised-cosine with unit energy per symbol
  function automatic real rrc(input real t, input real beta);
    real pi;
    real num;
    real den;
    pi = 3.14159265358979323846;
    if (t == 0.0) return 1.0 - beta + 4.0 * beta / pi;
    if (beta > 0.0 && ((4.0 * beta * t) ** 2 - 1.0) ** 2 < 1e-12)
      return beta / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / pi) * $sin(
          pi / (4.0 * beta)
      ) + (1.0 - 2.0 / pi) * $cos(
          pi / (4.0 * beta)
      ));
    num = $sin(pi * t * (1.0 - beta)) + 4.0 * beta * t * $cos(pi * t * (1.0 + beta));
    den = pi * t * (1.0 - (4.0 * beta * t) ** 2);
    return num / den;
  endfunction

  function automatic void make_rrc(input real beta);
    for (int i = 0; i < PULSE_LEN; i++) begin
      pulse_re[i] = rrc(real'(i - SPAN * OVERSAMPLE) / OVERSAMPLE, beta);
      pulse_im[i] = 0.0;
    end
  endfunction

  // Read a pulse file: point count, then one "re im" pair per line on the same grid
  function automatic void load_pulse(input string name);
    int  fd;
    int  count;
    real re;
    real im;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "TX: cannot open pulse file %s", name);
    void'($fscanf(fd, "%d", count));
    if (count != PULSE_LEN)
      $fatal(1, "TX: pulse file has %0d points, expected %0d", count, PULSE_LEN);
    for (int i = 0; i < PULSE_LEN; i++) begin
      if ($fscanf(fd, "%f %f", re, im) != 2) $fatal(1, "TX: short pulse file %s", name);
      pulse_re[i] = re;
      pulse_im[i] = im;
    end
    $fclose(fd);
  endfunction

  // Advance the randomizer by one bit
  function automatic logic pn_bit();
    logic feedback;
    case (pn_length)
      7: feedback = pn_state[6] ^ pn_state[5];
      9: feedback = pn_state[8] ^ pn_state[4];
      15: feedback = pn_state[14] ^ pn_state[13];
      31: feedback = pn_state[30] ^ pn_state[27];
      default: feedback = pn_state[22] ^ pn_state[17];
    endcase
    pn_state = {pn_state[30:0], feedback};
    return feedback;
  endfunction

  // Restart the randomizer of every idle tributary, each from its own seed
  function automatic void reset_tributaries();
    for (int k = 0; k < 12; k++) trib_state[k] = 7'(k + 1);
    trib_count = 0;
  endfunction

  // Next bit of an idle tributary, whose own short randomizer restarts every trib_period symbols
  function automatic logic trib_bit(input int position);
    logic feedback;
    feedback = trib_state[position][6] ^ trib_state[position][5];
    trib_state[position] = {trib_state[position][5:0], feedback};
    return feedback;
  endfunction

  function automatic int gray_inverse(input int label);
    int index;
    index = label;
    for (int shift = label >> 1; shift != 0; shift >>= 1) index ^= shift;
    return index;
  endfunction

  // Map the next symbol and keep it in the ring
  function automatic void make_symbol();
    int  bits_axis;
    int  levels;
    int  label_i;
    int  label_q;
    int  index_i;
    int  index_q;
    real scale;
    bit  iid;
    logic value;
    bits_axis = order + 1;
    levels = 1 << bits_axis;

    // Switch to independent data from the symbol iid_from on
    iid = iid_from >= 0 && next_index >= iid_from;
    if (iid && mode != MODE_DATA) mode = MODE_DATA;
    if (!iid && pn_period > 0 && pn_count == pn_period) begin
      pn_state = pn_seed;
      pn_count = 0;
    end
    if (trib_count == trib_period) reset_tributaries();

    // Draw the label bits, b0 first (I MSB), with idle and missing tributaries
    label_i = 0;
    label_q = 0;
    if (mode != MODE_IDLE) begin
      for (int k = 0; k < 2 * bits_axis; k++) begin
        value = pn_bit();
        if (!iid && trib_missing[k]) value = 1'b0;
        else if (!iid && trib_idle[k]) value = trib_bit(k);
        if (k < bits_axis) label_i = (label_i << 1) | int'(value);
        else label_q = (label_q << 1) | int'(value);
      end
    end
    pn_count++;
    trib_count++;
    index_i = gray_inverse(label_i);
    index_q = gray_inverse(label_q);
    scale = (mode == MODE_MISSING) ? 0.0 : gain * hd_pkg::LEVEL_A[order] / 2048.0;
    symbol_re[next_index%RING] = (2 * index_i - levels + 1) * scale;
    symbol_im[next_index%RING] = (2 * index_q - levels + 1) * scale;
    if (symbol_fd != 0)
      $fwrite(symbol_fd, "%0d %0d %0d %0d\n", next_index, order, index_i, index_q);
    next_index++;
  endfunction

  // Shaped waveform at time t in symbols
  function automatic void waveform(input real t, output real re, output real im);
    longint first;
    longint last;
    real offset;
    real position;
    int base;
    real frac;
    real p_re;
    real p_im;
    first = longint'($floor(t)) - SPAN + 1;
    last  = longint'($floor(t)) + SPAN;
    while (next_index <= last) make_symbol();
    re = 0.0;
    im = 0.0;
    for (longint n = first; n <= last; n++) begin
      if (n < 0 || n <= next_index - RING) continue;
      offset = t - real'(n);
      position = (offset + SPAN) * OVERSAMPLE;
      base = int'($floor(position));
      if (base < 0 || base >= PULSE_LEN - 1) continue;
      frac = position - base;
      p_re = pulse_re[base] * (1.0 - frac) + pulse_re[base+1] * frac;
      p_im = pulse_im[base] * (1.0 - frac) + pulse_im[base+1] * frac;
      re += symbol_re[n%RING] * p_re - symbol_im[n%RING] * p_im;
      im += symbol_re[n%RING] * p_im + symbol_im[n%RING] * p_re;
    end
  endfunction

  // Produce one sample per clock
  always @(posedge i_clk) begin
    real re;
    real im;
    if (i_run) begin
      waveform(i_time, re, im);
      o_re <= re;
      o_im <= im;
    end else begin
      o_re <= 0.0;
      o_im <= 0.0;
    end
  end

  final if (symbol_fd != 0) $fclose(symbol_fd);

endmodule
