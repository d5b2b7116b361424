// Radix-4 digits of an eps factor

module hd_adapt_booth
  import hd_pkg::*;
(
    input  logic signed [ADAPT_FACTOR_W-1:0] i_factor,
    output booth_t      [  ADAPT_DIGITS-1:0] o_digits
);

  // Digit j is -2 f[2j+1] + f[2j] + f[2j-1], with f[-1] = 0 and the sign repeated above the top bit
  logic [2*ADAPT_DIGITS:0] bits;

  assign bits = {(2 * ADAPT_DIGITS)'(i_factor), 1'b0};

  always_comb begin
    for (int j = 0; j < ADAPT_DIGITS; j++) begin
      logic high;
      logic middle;
      logic low;
      high = bits[2*j+2];
      middle = bits[2*j+1];
      low = bits[2*j];
      o_digits[j].neg = high;
      o_digits[j].one = middle ^ low;
      o_digits[j].two = (high & ~middle & ~low) | (~high & middle & low);
    end
  end

endmodule
