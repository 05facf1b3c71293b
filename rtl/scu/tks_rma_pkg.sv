// ============================================================================
// tks_rma_pkg.sv : reciprocal-multiply-arctangent dimensioning and tables
// ============================================================================

package tks_rma_pkg;

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  typedef enum logic {
    RmaRecip = 1'b0,
    RmaAtan  = 1'b1
  } rma_func_e;

  typedef struct packed {
    logic x_neg;
    logic y_neg;
    logic swap;
    logic ok;
  } rma_octant_t;

  localparam int unsigned RmaAngleGuard = 3;
  localparam int unsigned RmaEvalGuard = 3;
  localparam int unsigned RmaMulMaxW = 16;
  localparam int unsigned RmaFrontStages = 4;
  localparam int unsigned RmaSeriesTerms = 64;

  localparam real RmaPi = 3.141592653589793;

  // ==========================================================================
  // Dimensioning
  // ==========================================================================

  function automatic int unsigned rma_degree(int unsigned sample_w);
    if (sample_w <= 10) return 0;
    if (sample_w <= 16) return 1;
    return 2;
  endfunction

  function automatic int unsigned rma_recip_frac(int unsigned sample_w);
    return sample_w + 1;
  endfunction

  function automatic int unsigned rma_quot_frac(int unsigned sample_w);
    return sample_w;
  endfunction

  function automatic int unsigned rma_angle_frac(int unsigned sample_w);
    return sample_w - 1 + RmaAngleGuard;
  endfunction

  function automatic int unsigned rma_eval_guard(int unsigned sample_w);
    return (rma_degree(sample_w) == 0) ? 0 : RmaEvalGuard;
  endfunction

  // Table index bits K
  function automatic int unsigned rma_index_bits(rma_func_e func, int unsigned sample_w);
    int unsigned degree;
    degree = rma_degree(sample_w);
    if (func == RmaRecip) return (degree == 0) ? sample_w - 1 : (sample_w + 1) / (degree + 1);
    return (degree == 0) ? rma_quot_frac(sample_w) : (sample_w - 1) / (degree + 1);
  endfunction

  // Argument bits below the index, M
  function automatic int unsigned rma_offset_bits(rma_func_e func, int unsigned sample_w);
    if (func == RmaRecip) return sample_w - 1 - rma_index_bits(func, sample_w);
    return rma_quot_frac(sample_w) - rma_index_bits(func, sample_w);
  endfunction

  // The arctangent index carries the integer bit of z
  function automatic int unsigned rma_index_width(rma_func_e func, int unsigned sample_w);
    return rma_index_bits(func, sample_w) + ((func == RmaAtan) ? 1 : 0);
  endfunction

  function automatic int unsigned rma_arg_width(rma_func_e func, int unsigned sample_w);
    return rma_index_width(func, sample_w) + rma_offset_bits(func, sample_w);
  endfunction

  function automatic int unsigned rma_entries(rma_func_e func, int unsigned sample_w);
    return (1 << rma_index_bits(func, sample_w)) + ((func == RmaAtan) ? 1 : 0);
  endfunction

  // Fraction bits of the argument S and of the result F
  function automatic int unsigned rma_arg_frac(rma_func_e func, int unsigned sample_w);
    return (func == RmaRecip) ? sample_w : rma_quot_frac(sample_w);
  endfunction

  function automatic int unsigned rma_result_frac(rma_func_e func, int unsigned sample_w);
    return (func == RmaRecip) ? rma_recip_frac(sample_w) : rma_angle_frac(sample_w);
  endfunction

  // R reaches 2^(Fr+1) and alpha reaches 2^(Fa-2), both unsigned
  function automatic int unsigned rma_result_width(rma_func_e func, int unsigned sample_w);
    return (func == RmaRecip) ? rma_recip_frac(sample_w) + 2 : rma_angle_frac(sample_w) - 1;
  endfunction

  // ==========================================================================
  // Real helpers
  // ==========================================================================

  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    for (int k = 0; k < exponent; k++) value = value * 2.0;
    for (int k = 0; k > exponent; k--) value = value / 2.0;
    return value;
  endfunction

  // Euler series, kept to plain arithmetic so every tool folds it alike
  function automatic real atan_series(real m);
    real ratio;
    real term;
    real sum;
    ratio = m * m / (1.0 + m * m);
    term  = m / (1.0 + m * m);
    sum   = 0.0;
    for (int n = 0; n < RmaSeriesTerms; n++) begin
      sum  = sum + term;
      term = term * ratio * real'(2 * n + 2) / real'(2 * n + 3);
    end
    return sum;
  endfunction

  // Value and first two Taylor coefficients at m
  function automatic real rma_taylor(rma_func_e func, int unsigned order, real m);
    real q;
    if (func == RmaRecip) begin
      case (order)
        0:       return 1.0 / m;
        1:       return -1.0 / (m * m);
        default: return 1.0 / ((m * m) * m);
      endcase
    end
    q = 1.0 + m * m;
    case (order)
      0:       return atan_series(m) / RmaPi;
      1:       return 1.0 / (RmaPi * q);
      default: return -m / ((RmaPi * q) * q);
    endcase
  endfunction

  // ==========================================================================
  // Table entries
  // ==========================================================================

  function automatic longint rma_coef(rma_func_e func, int unsigned sample_w, int unsigned index,
                                      int unsigned order);
    int unsigned offset_bits;
    int unsigned guard;
    int          exponent;
    longint      centre;
    real         origin;
    real         value;
    longint      coef;

    offset_bits = rma_offset_bits(func, sample_w);
    guard = rma_eval_guard(sample_w);
    origin = (func == RmaRecip) ? 0.5 : 0.0;

    centre = longint'(index) << offset_bits;
    if (offset_bits > 0) centre = centre + (longint'(1) << (offset_bits - 1));

    exponent = int'(rma_result_frac(func, sample_w) + guard + order * offset_bits) -
        int'(order * rma_arg_frac(func, sample_w));
    if (order == 2) exponent = exponent - 1;

    value =
        rma_taylor(func, order, origin + real'(centre) * pow2(-int'(rma_arg_frac(func, sample_w))));

    // Real to integer conversion rounds to nearest, ties away from zero
    coef = longint'(value * pow2(exponent));
    if (order == 0 && guard > 0) coef = coef + (longint'(1) << (guard - 1));
    return coef;
  endfunction

  function automatic int unsigned rma_signed_width(longint value);
    int unsigned width;
    width = 1;
    while (value >= (longint'(1) << (width - 1)) || value < -(longint'(1) << (width - 1))) width++;
    return width;
  endfunction

  function automatic int unsigned rma_coef_width(rma_func_e func, int unsigned sample_w,
                                                 int unsigned order);
    int unsigned width;
    int unsigned entry_width;
    width = 1;
    for (int unsigned i = 0; i < rma_entries(func, sample_w); i++) begin
      entry_width = rma_signed_width(rma_coef(func, sample_w, i, order));
      if (entry_width > width) width = entry_width;
    end
    return width;
  endfunction

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  // Operand multiplied by T in Horner step j (highest coefficient first)
  function automatic int unsigned rma_step_operand_width(rma_func_e func, int unsigned sample_w,
                                                         int unsigned step);
    int unsigned degree;
    int unsigned width;
    degree = rma_degree(sample_w);
    width  = rma_coef_width(func, sample_w, degree);
    for (int unsigned j = 0; j < step; j++) begin
      width = ((width > rma_coef_width(func, sample_w, degree - 1 - j)) ? width :
               rma_coef_width(func, sample_w, degree - 1 - j)) + 1;
    end
    return width;
  endfunction

  function automatic int unsigned rma_step_stages(rma_func_e func, int unsigned sample_w,
                                                  int unsigned step);
    return (rma_step_operand_width(func, sample_w, step) > RmaMulMaxW) ? 2 : 1;
  endfunction

  // Lookup stage plus the Horner steps
  function automatic int unsigned rma_eval_latency(rma_func_e func, int unsigned sample_w);
    int unsigned latency;
    latency = 1;
    for (int unsigned j = 0; j < rma_degree(sample_w); j++) begin
      latency = latency + rma_step_stages(func, sample_w, j);
    end
    return latency;
  endfunction

  function automatic int unsigned rma_mul_latency(int unsigned sample_w);
    return 1 + ((sample_w > RmaMulMaxW) ? 1 : 0) +
        ((rma_result_width(RmaRecip, sample_w) > RmaMulMaxW) ? 1 : 0);
  endfunction

  function automatic int unsigned rma_raw_latency(int unsigned sample_w);
    return RmaFrontStages + rma_eval_latency(RmaRecip, sample_w) + rma_mul_latency(sample_w) +
        rma_eval_latency(RmaAtan, sample_w) + 1;
  endfunction

  // ==========================================================================
  // Error budget in output ulps
  // ==========================================================================

  function automatic real rma_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real rma_square_root(real value);
    real root;
    root = (value > 1.0) ? value : 1.0;
    for (int k = 0; k < 60; k++) root = 0.5 * (root + value / root);
    return root;
  endfunction

  // Taylor coefficient of order degree + 1, whose peak bounds the remainder
  function automatic real rma_remainder_coef(rma_func_e func, int unsigned degree, real m);
    real q;
    if (degree < 2) return rma_taylor(func, 2, m);
    if (func == RmaRecip) return -1.0 / ((m * m) * (m * m));
    q = 1.0 + m * m;
    return (3.0 * m * m - 1.0) / (3.0 * ((RmaPi * q) * q) * q);
  endfunction

  // Every remainder coefficient is monotonic in magnitude on each segment,
  // except the arctangent one of degree 1, which peaks at m = 1/sqrt(3).
  function automatic real rma_remainder_peak(rma_func_e func, int unsigned degree, real low,
                                             real high);
    real peak;
    real turn;
    peak = rma_abs(rma_remainder_coef(func, degree, low));
    if (rma_abs(rma_remainder_coef(func, degree, high)) > peak) begin
      peak = rma_abs(rma_remainder_coef(func, degree, high));
    end
    if (func == RmaAtan && degree == 1 && low * low < 1.0 / 3.0 && high * high > 1.0 / 3.0) begin
      turn = 1.0 / rma_square_root(3.0);
      if (rma_abs(rma_remainder_coef(func, degree, turn)) > peak) begin
        peak = rma_abs(rma_remainder_coef(func, degree, turn));
      end
    end
    return peak;
  endfunction

  // Largest evaluator error in result LSBs over every table segment. Each
  // coefficient is within half its LSB, and the reciprocal error is weighted
  // by the top of its segment because it reaches z scaled by bn <= an.
  function automatic real rma_eval_error_lsb(rma_func_e func, int unsigned sample_w);
    int unsigned degree;
    int unsigned offset_bits;
    int unsigned guard;
    int unsigned arg_frac;
    longint      centre;
    real         origin;
    real         reach;
    real         middle;
    real         internal;
    real         remainder;
    real         error;
    real         weight;
    real         worst;

    degree = rma_degree(sample_w);
    offset_bits = rma_offset_bits(func, sample_w);
    guard = rma_eval_guard(sample_w);
    arg_frac = rma_arg_frac(func, sample_w);
    origin = (func == RmaRecip) ? 0.5 : 0.0;
    reach = (offset_bits > 0) ? pow2(int'(offset_bits) - 1 - int'(arg_frac)) : 0.0;

    // C0, C1 times |T| / 2^M, and the floor of P, in LSBs of P
    internal = 0.5 + 0.25 + 1.0;

    // C2 times T^2 / 2^(2M-1), and the floor of Q times |T| / 2^M
    if (degree == 2) internal = internal + 0.25 + 0.5;

    worst = 0.0;
    for (int unsigned i = 0; i < rma_entries(func, sample_w); i++) begin
      centre = longint'(i) << offset_bits;
      if (offset_bits > 0) centre = centre + (longint'(1) << (offset_bits - 1));
      middle = origin + real'(centre) * pow2(-int'(arg_frac));

      if (degree == 0) begin
        error = 0.5;
      end else begin
        remainder = rma_remainder_peak(func, degree, middle - reach, middle + reach);
        for (int unsigned k = 0; k <= degree; k++) remainder = remainder * reach;
        remainder = remainder * pow2(int'(rma_result_frac(func, sample_w) + guard));
        error = 0.5 + (internal + remainder) * pow2(-int'(guard));
      end

      weight = (func == RmaRecip) ? middle + reach : 1.0;
      if (error * weight > worst) worst = error * weight;
    end
    return worst;
  endfunction

  function automatic real rma_recip_error_ulp(int unsigned sample_w);
    return rma_eval_error_lsb(RmaRecip, sample_w) *
        pow2(int'(sample_w) - 1 - int'(rma_recip_frac(sample_w))) / RmaPi;
  endfunction

  function automatic real rma_mul_error_ulp(int unsigned sample_w);
    return pow2(int'(sample_w) - 1 - int'(rma_quot_frac(sample_w))) / RmaPi;
  endfunction

  function automatic real rma_atan_error_ulp(int unsigned sample_w);
    return rma_eval_error_lsb(RmaAtan, sample_w) *
        pow2(int'(sample_w) - 1 - int'(rma_angle_frac(sample_w)));
  endfunction

endpackage
