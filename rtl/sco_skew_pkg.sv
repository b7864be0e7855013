package sco_skew_pkg;

  import sco_pkg::*;
  import sco_taps_pkg::*;

  // bounds of a datapath value
  typedef struct packed {
    longint lo;
    longint hi;
  } range_t;

  localparam int unsigned PASS_LATENCY = SKEW_LATENCY / 2;
  localparam int unsigned DERIV_SHIFT = 10;
  localparam int unsigned CORR_SHIFT = TAP_FRAC + SKEW_FRAC - DERIV_SHIFT;

  // square term of the skew, tau^2 / 2 in units of Ts^2 * 2^-18
  localparam int unsigned SQUARE_SHIFT = 2 * SKEW_FRAC - 17;
  localparam int unsigned SQUARE_TERM_SHIFT = 18;

  // midpoint interpolation of an excluded sample from its eight nearest
  // neighbors, Lagrange weights of degree seven in units of 2^-8
  localparam int unsigned FILL_TAPS = 4;
  localparam int unsigned FILL_SHIFT = 8;
  localparam int FILL_WEIGHT[FILL_TAPS] = '{205, -102, 29, -4};

  localparam range_t SAMPLE_RANGE = '{
      lo: -(longint'(1) <<< (SAMPLE_W - 1)),
      hi: (longint'(1) <<< (SAMPLE_W - 1)) - 1
  };

  localparam range_t SKEW_RANGE = '{
      lo: -(longint'(1) <<< (SKEW_W - 1)),
      hi: (longint'(1) <<< (SKEW_W - 1)) - 1
  };

  localparam longint SQUARE_MAX = ((longint'(1) <<< (2 * (SKEW_W - 1)))
      + (longint'(1) <<< (SQUARE_SHIFT - 1))) >>> SQUARE_SHIFT;
  localparam range_t SQUARE_RANGE = '{lo: 0, hi: SQUARE_MAX};
  localparam int unsigned SQUARE_W = $clog2(SQUARE_MAX + 1);
  localparam int unsigned SQUARE_PRODUCT_W = 2 * SKEW_W - 1;

  typedef logic [SQUARE_W-1:0] square_t;

  function automatic square_t square_of(skew_t skew);
    longint product;
    product = longint'(skew) * longint'(skew);
    return square_t'((product + (longint'(1) <<< (SQUARE_SHIFT - 1))) >>> SQUARE_SHIFT);
  endfunction

  // canonical signed digits of the taps
  function automatic int csd_digit(int value, int unsigned position);
    int rest;
    int digit;
    rest  = value;
    digit = 0;
    for (int unsigned index = 0; index <= position; index++) begin
      digit = 0;
      if (rest[0]) begin
        digit = ((rest & 3) == 1) ? 1 : -1;
        rest  = rest - digit;
      end
      rest = rest >>> 1;
    end
    return digit;
  endfunction

  function automatic int unsigned tap_digits();
    int magnitude;
    magnitude = 0;
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      if (TAP[tap] > magnitude) begin
        magnitude = TAP[tap];
      end
      if (-TAP[tap] > magnitude) begin
        magnitude = -TAP[tap];
      end
    end
    return unsigned'($clog2(magnitude + 1) + 1);
  endfunction

  localparam int unsigned TAP_DIGITS = tap_digits();

  // digit masks, bit tap * TAP_DIGITS + position
  localparam int unsigned DIGIT_BITS = TAPS * TAP_DIGITS;

  function automatic logic [DIGIT_BITS-1:0] digit_mask(int sign);
    logic [DIGIT_BITS-1:0] mask;
    mask = '0;
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      for (int unsigned position = 0; position < TAP_DIGITS; position++) begin
        mask[tap*TAP_DIGITS+position] = (csd_digit(TAP[tap], position) == sign);
      end
    end
    return mask;
  endfunction

  localparam logic [DIGIT_BITS-1:0] PLUS_DIGITS = digit_mask(1);
  localparam logic [DIGIT_BITS-1:0] MINUS_DIGITS = digit_mask(-1);
  localparam int unsigned NUM_TERMS = $countones(PLUS_DIGITS | MINUS_DIGITS);

  // row of the partial product for one digit
  function automatic int unsigned term_index(int unsigned tap, int unsigned position);
    logic [DIGIT_BITS-1:0] below;
    below = ~({DIGIT_BITS{1'b1}} << (tap * TAP_DIGITS + position));
    return unsigned'($countones((PLUS_DIGITS | MINUS_DIGITS) & below));
  endfunction

  // Every partial product enters the tree with its sign bit inverted, which
  // turns it into an unsigned row. This constant takes back the offsets, adds
  // the +1 of each negated term and the rounding half of the derivative.
  function automatic longint tree_constant(int unsigned diff_width);
    longint value;
    value = longint'(1) <<< (DERIV_SHIFT - 1);
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      for (int unsigned position = 0; position < TAP_DIGITS; position++) begin
        if (PLUS_DIGITS[tap*TAP_DIGITS+position] || MINUS_DIGITS[tap*TAP_DIGITS+position]) begin
          value -= longint'(1) <<< (diff_width - 1 + position);
        end
        if (MINUS_DIGITS[tap*TAP_DIGITS+position]) begin
          value += longint'(1) <<< position;
        end
      end
    end
    return value;
  endfunction

  // 3:2 compressor tree
  // The level is signed because slang also evaluates the branch not taken at
  // level 0, where an unsigned level - 1 runs the loop up to slang's step
  // limit and costs about a second of elaboration per lane.
  function automatic int unsigned tree_rows(int unsigned rows, int level);
    int unsigned count;
    count = rows;
    for (int index = 0; index < level; index++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels;
    levels = 0;
    while (tree_rows(
        rows, levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  // range arithmetic
  function automatic int unsigned signed_width(range_t range);
    int unsigned width;
    width = 1;
    while (range.lo < -(longint'(1) <<< (width - 1))
           || range.hi > (longint'(1) <<< (width - 1)) - 1) begin
      width++;
    end
    return width;
  endfunction

  function automatic range_t multiply_range(range_t a, range_t b);
    longint corner [4];
    range_t result;
    corner[0] = a.lo * b.lo;
    corner[1] = a.lo * b.hi;
    corner[2] = a.hi * b.lo;
    corner[3] = a.hi * b.hi;
    result = '{lo: corner[0], hi: corner[0]};
    for (int unsigned index = 1; index < 4; index++) begin
      if (corner[index] < result.lo) begin
        result.lo = corner[index];
      end
      if (corner[index] > result.hi) begin
        result.hi = corner[index];
      end
    end
    return result;
  endfunction

  function automatic range_t subtract_range(range_t a, range_t b);
    return '{lo: a.lo - b.hi, hi: a.hi - b.lo};
  endfunction

  function automatic range_t offset_range(range_t range, longint offset);
    return '{lo: range.lo + offset, hi: range.hi + offset};
  endfunction

  function automatic range_t shift_range(range_t range, int unsigned shift);
    return '{lo: range.lo >>> shift, hi: range.hi >>> shift};
  endfunction

  // one pass, from the range of the stream it differentiates
  function automatic range_t diff_range(range_t data);
    range_t stream;
    stream.lo = (data.lo < 0) ? data.lo : 0;
    stream.hi = (data.hi > 0) ? data.hi : 0;
    return subtract_range(stream, stream);
  endfunction

  function automatic range_t sum_range(range_t data);
    range_t diff;
    range_t sum;
    range_t term;
    diff = diff_range(data);
    sum  = '{lo: 0, hi: 0};
    for (int unsigned tap = 0; tap < TAPS; tap++) begin
      term = multiply_range(diff, '{lo: longint'(TAP[tap]), hi: longint'(TAP[tap])});
      sum.lo += term.lo;
      sum.hi += term.hi;
    end
    return offset_range(sum, longint'(1) <<< (DERIV_SHIFT - 1));
  endfunction

  function automatic range_t deriv_range(range_t data);
    return shift_range(sum_range(data), DERIV_SHIFT);
  endfunction

  function automatic range_t product_range(range_t data);
    return offset_range(multiply_range(SKEW_RANGE, deriv_range(data)),
                        longint'(1) <<< (CORR_SHIFT - 1));
  endfunction

  function automatic range_t corr_range(range_t data);
    return shift_range(product_range(data), CORR_SHIFT);
  endfunction


  // second difference and square term
  function automatic range_t pair_range(range_t data);
    range_t stream;
    stream.lo = (data.lo < 0) ? data.lo : 0;
    stream.hi = (data.hi > 0) ? data.hi : 0;
    return '{lo: 2 * stream.lo, hi: 2 * stream.hi};
  endfunction

  function automatic range_t second_diff_range(range_t data);
    range_t pair;
    pair = pair_range(data);
    return subtract_range(pair, pair);
  endfunction

  function automatic range_t square_product_range(range_t data);
    range_t product;
    product = multiply_range(SQUARE_RANGE, second_diff_range(data));
    return offset_range(product, longint'(1) <<< (SQUARE_TERM_SHIFT - 1));
  endfunction

  function automatic range_t square_term_range(range_t data);
    return shift_range(square_product_range(data), SQUARE_TERM_SHIFT);
  endfunction

  function automatic range_t result_range(range_t data, bit square);
    range_t result;
    result = subtract_range(SAMPLE_RANGE, corr_range(data));
    return square ? subtract_range(result, square_term_range(data)) : result;
  endfunction

  // Bound of a fill sum over data of the given width. Each pair of
  // neighbors spans [-2^width, 2^width - 2] whatever the data range, so the
  // bound holds for every input word.
  function automatic range_t fill_range(int unsigned width);
    range_t pair;
    range_t sum;
    range_t weight;
    range_t term;
    pair = '{lo: -(longint'(1) <<< width), hi: (longint'(1) <<< width) - 2};
    sum  = '{lo: 0, hi: 0};
    for (int unsigned tap = 0; tap < FILL_TAPS; tap++) begin
      weight = '{lo: longint'(FILL_WEIGHT[tap]), hi: longint'(FILL_WEIGHT[tap])};
      term   = multiply_range(pair, weight);
      sum.lo += term.lo;
      sum.hi += term.hi;
    end
    return offset_range(sum, longint'(1) <<< (FILL_SHIFT - 1));
  endfunction

  // the second pass differentiates the output of the first
  localparam range_t FIRST_RANGE = SAMPLE_RANGE;
  localparam range_t SECOND_RANGE = result_range(FIRST_RANGE, 1'b0);

endpackage
