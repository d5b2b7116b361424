// Tap row reflection about the centre

module hd_adapt_reflect
  import hd_pkg::*;
#(
    parameter bit CROSS = 1'b0
) (
    input  ctap_t [    NTAPS-1:0] i_row,
    input  logic  [TAP_IDX_W-1:0] i_center,
    output ctap_t [    NTAPS-1:0] o_row,
    output logic                  o_sat
);

  localparam int EXT_LEN = 3 * NTAPS;
  localparam int SHIFT_W = TAP_IDX_W + 1;
  localparam tap_t TAP_MAX = tap_t'(2 ** (TAP_W - 1) - 1);
  localparam tap_t TAP_MIN = tap_t'(-(2 ** (TAP_W - 1)));

  // Output k takes input 2c-k, which is the reversed row shifted by 2*NTAPS-1-2c
  logic  [SHIFT_W-1:0] shift;
  ctap_t [EXT_LEN-1:0] ext;
  ctap_t [EXT_LEN-1:0] shifted;
  logic  [  NTAPS-1:0] clip;

  assign shift = {~i_center, 1'b1};

  // Reverse the row into the middle of a zero-padded line
  always_comb begin
    ext = '0;
    for (int k = 0; k < NTAPS; k++) begin
      ext[NTAPS+k] = i_row[NTAPS-1-k];
    end
  end

  // Shift right one bit of the amount per level
  always_comb begin
    shifted = ext;
    for (int bit_index = 0; bit_index < SHIFT_W; bit_index++) begin
      if (shift[bit_index]) begin
        for (int k = 0; k < EXT_LEN; k++) begin
          shifted[k] = (k + (1 << bit_index) < EXT_LEN) ? shifted[k+(1<<bit_index)] : '0;
        end
      end
    end
  end

  // Negate with saturation at the tap range
  function automatic tap_t negate(tap_t value);
    return (value == TAP_MIN) ? TAP_MAX : -value;
  endfunction

  // Conjugate, and negate as well on a cross path
  always_comb begin
    for (int k = 0; k < NTAPS; k++) begin
      if (CROSS) begin
        o_row[k].re = negate(shifted[k].re);
        o_row[k].im = shifted[k].im;
        clip[k]     = shifted[k].re == TAP_MIN;
      end else begin
        o_row[k].re = shifted[k].re;
        o_row[k].im = negate(shifted[k].im);
        clip[k]     = shifted[k].im == TAP_MIN;
      end
    end
  end

  assign o_sat = |clip;

endmodule
