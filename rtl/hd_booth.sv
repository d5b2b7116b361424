// Radix-4 digits of a signed factor

module hd_booth
  import hd_pkg::*;
#(
    parameter int W = ADAPT_FACTOR_W
) (
    input  logic signed [      W-1:0] i_factor,
    input  logic                      i_valid,
    output booth_t      [(W+1)/2-1:0] o_digits
);

  localparam int DIGITS = (W + 1) / 2;

  // Digit j is -2 f[2j+1] + f[2j] + f[2j-1], with f[-1] = 0 and the sign repeated above the top bit
  // A factor that is not valid gets zero digits.
  logic [2*DIGITS:0] bits;

  assign bits = {(2 * DIGITS)'(i_factor), 1'b0};

  always_comb begin
    for (int j = 0; j < DIGITS; j++) begin
      logic high;
      logic middle;
      logic low;
      high = bits[2*j+2];
      middle = bits[2*j+1];
      low = bits[2*j];
      o_digits[j].neg = high & i_valid;
      o_digits[j].one = (middle ^ low) & i_valid;
      o_digits[j].two = ((high & ~middle & ~low) | (~high & middle & low)) & i_valid;
    end
  end

endmodule
