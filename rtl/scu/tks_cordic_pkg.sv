// ============================================================================
// tks_cordic_pkg.sv : CORDIC atan2 dimensioning and constants
// ============================================================================

package tks_cordic_pkg;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  // Pre-rotation applied ahead of the iterations
  typedef enum logic [1:0] {
    QuadrantRight = 2'd0,
    QuadrantUpper = 2'd1,
    QuadrantLower = 2'd2
  } cordic_quadrant_e;

  typedef struct packed {
    logic valid;
    logic ok;
  } cordic_flags_t;

  // Integer bits above the input sign position in the x/y datapath
  localparam int unsigned CordicGuardBits = 2;

  // Pipeline stages ahead of the first iteration
  localparam int unsigned CordicFrontStages = 2;

  localparam real Pi = 3.141592653589793;

  // --------------------------------------------------------------------------
  // Real helpers
  // --------------------------------------------------------------------------

  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    for (int k = 0; k < exponent; k++) value = value * 2.0;
    for (int k = 0; k > exponent; k--) value = value / 2.0;
    return value;
  endfunction

  function automatic int unsigned ceil_log2(real value);
    int unsigned bits;
    bits = 0;
    while (pow2(bits) < value) bits++;
    return bits;
  endfunction

  function automatic real square_root(real value);
    real root;
    root = (value > 1.0) ? value : 1.0;
    for (int k = 0; k < 60; k++) root = 0.5 * (root + value / root);
    return root;
  endfunction

  // --------------------------------------------------------------------------
  // Dimensioning
  // --------------------------------------------------------------------------

  function automatic int unsigned cordic_iterations(int unsigned sample_w);
    return sample_w + 1;
  endfunction

  // Bound of the truncation error per x/y component after n iterations, in
  // units of 2^-p. Iteration 0 shifts by zero and adds no error.
  function automatic real cordic_error_growth(int unsigned iterations);
    real growth;
    growth = 0.0;
    for (int unsigned i = 1; i < iterations; i++) growth = growth * (1.0 + pow2(-int'(i))) + 1.0;
    return growth;
  endfunction

  // Fraction bits of the x/y datapath, full scale 1.0 = 2^(W-1) input LSBs
  function automatic int unsigned cordic_p(int unsigned sample_w);
    return sample_w - 1 + ceil_log2(cordic_error_growth(cordic_iterations(sample_w))) + 1;
  endfunction

  // Guard bits of the angle datapath below the output LSB
  function automatic int unsigned cordic_g_alpha(int unsigned sample_w);
    return $clog2(sample_w - 1) + 2;
  endfunction

  function automatic int unsigned cordic_data_width(int unsigned sample_w);
    return cordic_p(sample_w) + CordicGuardBits + 1;
  endfunction

  function automatic int unsigned cordic_angle_width(int unsigned sample_w);
    return sample_w + cordic_g_alpha(sample_w);
  endfunction

  // Iterations with 2i - 1 > p leave x unchanged
  function automatic bit cordic_x_frozen(int unsigned sample_w, int unsigned index);
    return 2 * index > cordic_p(sample_w) + 1;
  endfunction

  function automatic int unsigned cordic_latency(int unsigned sample_w);
    return CordicFrontStages + cordic_iterations(sample_w);
  endfunction

  // --------------------------------------------------------------------------
  // Arctangent constants
  // --------------------------------------------------------------------------

  // atan(2^-i) / pi scaled to the angle datapath, rounded half up
  function automatic longint unsigned cordic_atan_const(int unsigned sample_w, int unsigned index);
    real value;
    value = $atan(pow2(-int'(index))) / Pi * pow2(int'(cordic_angle_width(sample_w)) - 1);
    return longint'(value);
  endfunction

  // --------------------------------------------------------------------------
  // Error budget in output ulps
  // --------------------------------------------------------------------------

  function automatic real cordic_residual_ulp(int unsigned sample_w);
    return $atan(pow2(1 - int'(cordic_iterations(sample_w)))) / Pi * pow2(int'(sample_w) - 1);
  endfunction

  function automatic real cordic_const_error_ulp(int unsigned sample_w);
    return real'(cordic_iterations(sample_w)) * pow2(-1 - int'(cordic_g_alpha(sample_w)));
  endfunction

  // Largest angle between the computed and the exact vector at any sign
  // decision. The normalized vector is at least 0.5 long and grows by the
  // CORDIC gain. Only the error normal to the vector turns it, and the x error
  // is weighted by the sine of the remaining angle.
  function automatic real cordic_datapath_error_ulp(int unsigned sample_w);
    int unsigned iterations;
    int unsigned p;
    real lsb;
    real ulp;
    real error_x;
    real error_y;
    real next_x;
    real gain;
    real remaining;
    real normal;
    real angle;
    real worst;
    real tail[64];

    iterations = cordic_iterations(sample_w);
    p = cordic_p(sample_w);
    lsb = pow2(-int'(p));
    ulp = pow2(1 - int'(sample_w));

    tail[iterations] = $atan(pow2(1 - int'(iterations)));
    for (int i = int'(iterations) - 1; i >= 0; i--) tail[i] = tail[i+1] + $atan(pow2(-i));

    error_x = 0.0;
    error_y = 0.0;
    gain = 1.0;
    worst = 0.0;
    for (int unsigned i = 0; i < iterations; i++) begin
      remaining = tail[i] + Pi * ulp;
      if (remaining > 1.0) remaining = 1.0;
      normal = (error_y + error_x * remaining) * lsb;
      angle  = normal / (0.5 * gain - (error_x + error_y) * lsb);
      if (angle > worst) worst = angle;

      // A frozen x drops the term 2^-i y, and |y| <= 1.5 gain sin(remaining)
      if (cordic_x_frozen(sample_w, i)) begin
        next_x = error_x + pow2(-int'(i)) * 1.5 * gain * remaining / lsb;
      end else begin
        next_x = error_x + pow2(-int'(i)) * error_y + ((i > 0) ? 1.0 : 0.0);
      end
      error_y = error_y + pow2(-int'(i)) * error_x + ((i > 0) ? 1.0 : 0.0);
      error_x = next_x;
      gain = gain * square_root(1.0 + pow2(-2 * int'(i)));
    end
    return worst / Pi / ulp;
  endfunction

  function automatic real cordic_error_bound_ulp(int unsigned sample_w);
    return cordic_residual_ulp(sample_w) + cordic_const_error_ulp(sample_w) +
        cordic_datapath_error_ulp(sample_w) + 0.5;
  endfunction

endpackage
