// Channel model

module hd_chan_bfm #(
    parameter int NPOL = 2,
    parameter int MAX_TAPS = 256,
    parameter int MAX_TONES = 4
) (
    input  logic                  i_clk,
    input  logic                  i_run,
    output real                   o_time,
    input  real                   i_re    [NPOL],
    input  real                   i_im    [NPOL],
    output logic [NPOL-1:0]       o_tvalid,
    output logic [NPOL-1:0][31:0] o_tdata
);

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 480.0e6;
  localparam int FULL_SCALE = 8191;

  // Settings
  real baud = 28.0e6;
  real ppm = 0.0;
  real time_offset = 0.0;
  real esn0_db = 99.0;
  real cfo_hz = 0.0;
  real phase_noise = 0.0;
  real amplitude = 1500.0;
  real xpol_re = 0.0;
  real xpol_im = 0.0;
  real xpol_gain[NPOL];
  int tone_count = 0;
  real tone_freq[MAX_TONES];
  real tone_amp[MAX_TONES];
  int valid_permille = 1000;
  bit mute = 1'b0;

  // Flat fade of the signal, not the noise, over a stretch of symbols
  real fade_start = -1.0;
  real fade_length = 0.0;
  real fade_gain = 1.0;

  // Noise shaping filter
  int noise_count = 0;
  real noise_tap[MAX_TAPS];
  real noise_line_re[NPOL][MAX_TAPS];
  real noise_line_im[NPOL][MAX_TAPS];

  // Sample-spaced echo line
  int tap_count = 1;
  real tap_re[MAX_TAPS];
  real tap_im[MAX_TAPS];
  real line_re[NPOL][MAX_TAPS];
  real line_im[NPOL][MAX_TAPS];

  // Running state
  longint sample_index = 0;
  real phase = 0.0;
  real noise_sigma = 0.0;
  int clipped = 0;
  bit gaussian_spare_valid = 1'b0;
  real gaussian_spare = 0.0;

  initial begin
    string name;
    string text;
    void'($value$plusargs("baud=%f", baud));
    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("time_offset=%f", time_offset));
    void'($value$plusargs("esn0=%f", esn0_db));
    void'($value$plusargs("cfo=%f", cfo_hz));
    void'($value$plusargs("phase_noise=%f", phase_noise));
    void'($value$plusargs("amplitude=%f", amplitude));
    void'($value$plusargs("xpol_re=%f", xpol_re));
    void'($value$plusargs("xpol_im=%f", xpol_im));
    xpol_gain[0] = 1.0;
    if (NPOL > 1) begin
      xpol_gain[1] = 1.0;
      void'($value$plusargs("xpol_into_h=%f", xpol_gain[0]));
      void'($value$plusargs("xpol_into_v=%f", xpol_gain[1]));
    end
    void'($value$plusargs("valid_permille=%d", valid_permille));
    for (int i = 0; i < MAX_TAPS; i++) begin
      tap_re[i] = 0.0;
      tap_im[i] = 0.0;
      for (int p = 0; p < NPOL; p++) begin
        line_re[p][i] = 0.0;
        line_im[p][i] = 0.0;
      end
    end
    tap_re[0] = 1.0;
    if ($value$plusargs("channel=%s", name)) load_channel(name);
    if ($test$plusargs("mute")) mute = 1'b1;
    for (int i = 0; i < MAX_TAPS; i++) begin
      noise_tap[i] = 0.0;
      for (int p = 0; p < NPOL; p++) begin
        noise_line_re[p][i] = 0.0;
        noise_line_im[p][i] = 0.0;
      end
    end
    if ($value$plusargs("noise_filter=%s", name)) load_noise_filter(name);
    for (int k = 0; k < MAX_TONES; k++) begin
      tone_freq[k] = 0.0;
      tone_amp[k]  = 0.0;
    end
    if ($value$plusargs("tone=%s", text)) parse_tone(text);
    if ($value$plusargs("fade=%s", text)) parse_fade(text);
    noise_sigma = $sqrt(SAMPLE_RATE / baud / (10.0 ** (esn0_db / 10.0)) / 2.0);
    o_time = time_offset;
    o_tvalid = '0;
    o_tdata = '0;
  end

  // Read a channel file: tap count, then one "re im" pair per line at the sample spacing
  function automatic void load_channel(input string name);
    int  fd;
    real re;
    real im;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "CHAN: cannot open channel file %s", name);
    void'($fscanf(fd, "%d", tap_count));
    if (tap_count < 1 || tap_count > MAX_TAPS) $fatal(1, "CHAN: %0d taps out of range", tap_count);
    for (int i = 0; i < tap_count; i++) begin
      if ($fscanf(fd, "%f %f", re, im) != 2) $fatal(1, "CHAN: short channel file %s", name);
      tap_re[i] = re;
      tap_im[i] = im;
    end
    $fclose(fd);
  endfunction

  // Read a real noise filter in the channel file format
  function automatic void load_noise_filter(input string name);
    int  fd;
    real re;
    real im;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "CHAN: cannot open noise filter %s", name);
    void'($fscanf(fd, "%d", noise_count));
    if (noise_count < 1 || noise_count > MAX_TAPS) $fatal(1, "CHAN: %0d noise taps", noise_count);
    for (int i = 0; i < noise_count; i++) begin
      if ($fscanf(fd, "%f %f", re, im) != 2) $fatal(1, "CHAN: short noise filter %s", name);
      noise_tap[i] = re;
    end
    $fclose(fd);
  endfunction

  // Filter white noise when a noise filter is loaded
  function automatic void noise_sample(input int p, output real re, output real im);
    if (noise_count == 0) begin
      re = noise_sigma * gaussian();
      im = noise_sigma * gaussian();
      return;
    end
    for (int i = noise_count - 1; i > 0; i--) begin
      noise_line_re[p][i] = noise_line_re[p][i-1];
      noise_line_im[p][i] = noise_line_im[p][i-1];
    end
    noise_line_re[p][0] = noise_sigma * gaussian();
    noise_line_im[p][0] = noise_sigma * gaussian();
    re = 0.0;
    im = 0.0;
    for (int i = 0; i < noise_count; i++) begin
      re += noise_tap[i] * noise_line_re[p][i];
      im += noise_tap[i] * noise_line_im[p][i];
    end
  endfunction

  // Parse "freq:amp" pairs separated by commas
  function automatic void parse_tone(input string text);
    int start;
    string item;
    real freq;
    real amp;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        item = text.substr(start, i - 1);
        if (tone_count < MAX_TONES && $sscanf(item, "%f:%f", freq, amp) == 2) begin
          tone_freq[tone_count] = freq;
          tone_amp[tone_count]  = amp;
          tone_count++;
        end
        start = i + 1;
      end
    end
  endfunction

  // Parse "start:length:depth", start and length in symbols, depth in dB
  function automatic void parse_fade(input string text);
    real depth;
    if ($sscanf(text, "%f:%f:%f", fade_start, fade_length, depth) != 3)
      $fatal(1, "CHAN: fade must be start:length:depth, got %s", text);
    fade_gain = 10.0 ** (-depth / 20.0);
  endfunction

  // Draw a unit normal value by Box-Muller
  function automatic real gaussian();
    real u1;
    real u2;
    real radius;
    if (gaussian_spare_valid) begin
      gaussian_spare_valid = 1'b0;
      return gaussian_spare;
    end
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    gaussian_spare = radius * $sin(2.0 * PI * u2);
    gaussian_spare_valid = 1'b1;
    return radius * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic [15:0] quantize(input real value);
    int level;
    level = int'($floor(value + 0.5));
    if (level > FULL_SCALE) begin
      level = FULL_SCALE;
      clipped++;
    end else if (level < -FULL_SCALE - 1) begin
      level = -FULL_SCALE - 1;
      clipped++;
    end
    return 16'(level);
  endfunction

  // Produce one quantized sample per clock
  always @(posedge i_clk) begin
    real mixed_re  [NPOL];
    real mixed_im  [NPOL];
    real echo_re;
    real echo_im;
    real out_re;
    real out_im;
    real rotate_re;
    real rotate_im;
    real angle;
    real noise_re;
    real noise_im;
    real signal_gain;
    if (i_run) begin
      signal_gain = 1.0;
      if (fade_start >= 0.0 && o_time >= fade_start && o_time < fade_start + fade_length)
        signal_gain = fade_gain;

      // Couple the polarizations
      for (int p = 0; p < NPOL; p++) begin
        mixed_re[p] = i_re[p];
        mixed_im[p] = i_im[p];
        // Scale the coupling into each polarization on its own for unequal leakage
        if (NPOL > 1) begin
          mixed_re[p] += xpol_gain[p] * (xpol_re * i_re[1-p] - xpol_im * i_im[1-p]);
          mixed_im[p] += xpol_gain[p] * (xpol_re * i_im[1-p] + xpol_im * i_re[1-p]);
        end
      end

      // Advance the oscillator with its phase noise
      phase += 2.0 * PI * cfo_hz / SAMPLE_RATE;
      if (phase_noise > 0.0) phase += phase_noise * gaussian();
      if (phase > PI) phase -= 2.0 * PI;
      if (phase < -PI) phase += 2.0 * PI;
      rotate_re = $cos(phase);
      rotate_im = $sin(phase);

      for (int p = 0; p < NPOL; p++) begin
        // Echo line
        for (int i = tap_count - 1; i > 0; i--) begin
          line_re[p][i] = line_re[p][i-1];
          line_im[p][i] = line_im[p][i-1];
        end
        line_re[p][0] = mixed_re[p];
        line_im[p][0] = mixed_im[p];
        echo_re = 0.0;
        echo_im = 0.0;
        for (int i = 0; i < tap_count; i++) begin
          echo_re += tap_re[i] * line_re[p][i] - tap_im[i] * line_im[p][i];
          echo_im += tap_re[i] * line_im[p][i] + tap_im[i] * line_re[p][i];
        end

        // Carrier offset, tones and noise
        out_re = signal_gain * (echo_re * rotate_re - echo_im * rotate_im);
        out_im = signal_gain * (echo_re * rotate_im + echo_im * rotate_re);
        for (int k = 0; k < tone_count; k++) begin
          angle = 2.0 * PI * tone_freq[k] * real'(sample_index) / SAMPLE_RATE;
          out_re += tone_amp[k] * $cos(angle);
          out_im += tone_amp[k] * $sin(angle);
        end
        noise_sample(p, noise_re, noise_im);
        out_re += noise_re;
        out_im += noise_im;

        // Muted input is exact zero, so the datapath lines fill with zeros
        if (mute) o_tdata[p] <= '0;
        else o_tdata[p] <= {quantize(out_im * amplitude), quantize(out_re * amplitude)};
        o_tvalid[p] <= (valid_permille >= 1000) || ($urandom % 1000 < valid_permille);
      end
      sample_index++;
    end else begin
      o_tvalid <= '0;
      o_tdata  <= '0;
    end

    // Resample with the clock offset
    o_time <= time_offset + real'(sample_index) * baud * (1.0 + ppm * 1e-6) / SAMPLE_RATE;
  end

endmodule
