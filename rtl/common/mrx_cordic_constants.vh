// ============================================================================
// mrx_cordic_constants.vh : CORDIC angle table and gain functions
// ============================================================================

// Included inside a module that declares Z_W (angle bits with fraction) and
// GAIN_W (bits of the inverse gain) before the include.
localparam integer SERIES_FRAC = 96;
localparam integer GAIN_FRAC = 60;

// Arctangent series in fixed point, exact at elaboration without reals
function automatic [127:0] atan_series(input [127:0] inverse);
  reg     [127:0] power;
  reg     [127:0] sum;
  integer         n;
  begin
    power = ({{127{1'b0}}, 1'b1} << SERIES_FRAC) / inverse;
    sum   = 128'd0;
    for (n = 0; n < 40; n = n + 1) begin
      if (n % 2 == 0) sum = sum + power / (2 * n + 1);
      else sum = sum - power / (2 * n + 1);
      power = power / (inverse * inverse);
    end
    atan_series = sum;
  end
endfunction

// atan(2^-i) in units of 2^-Z_W turn
function automatic [Z_W-1:0] atan_turn(input integer i);
  reg [127:0] quarter_pi;
  reg [127:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low Z_W bits of the quotient are kept, the rest are zero
  reg [127:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    quarter_pi = 4 * atan_series(128'd5) - atan_series(128'd239);
    angle      = (i == 0) ? quarter_pi : atan_series({{127{1'b0}}, 1'b1} << i);
    scaled     = ((angle << (Z_W - 3)) + (quarter_pi >> 1)) / quarter_pi;
    atan_turn  = scaled[Z_W-1:0];
  end
endfunction

// Inverse of the CORDIC growth, rounded to GAIN_W fraction bits
function automatic [GAIN_W-1:0] inverse_gain(input integer stages);
  reg     [127:0] growth;
  reg     [127:0] candidate;
  reg     [127:0] result;
  integer         i;
  integer         b;
  begin
    growth = {{127{1'b0}}, 1'b1} << GAIN_FRAC;
    for (i = 0; i < stages; i = i + 1) growth = growth + (growth >> (2 * i));
    result = 128'd0;
    for (b = GAIN_W; b >= 0; b = b - 1) begin
      candidate = result | ({{127{1'b0}}, 1'b1} << b);
      if (candidate * candidate * growth <= ({{127{1'b0}}, 1'b1} << (2 * GAIN_W + GAIN_FRAC)))
        result = candidate;
    end
    if ((2 * result + 1) * (2 * result + 1) * growth <=
        ({{127{1'b0}}, 1'b1} << (2 * GAIN_W + 2 + GAIN_FRAC)))
      result = result + 1;
    inverse_gain = result[GAIN_W-1:0];
  end
endfunction
