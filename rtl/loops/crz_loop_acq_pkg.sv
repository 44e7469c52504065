// Acquisition estimator types and helpers

package crz_loop_acq_pkg;
  import crz_pkg::*;

  localparam int unsigned INDEX_W = 8;
  localparam int unsigned INDEX_MAX = 2 ** INDEX_W - 1;
  localparam int unsigned DIFF_W = ADC_W + 2;
  localparam int unsigned CLOCK_W = DIFF_W + 2;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned ANGLE_W = 13;
  localparam int unsigned APPLIED_W = 13;
  localparam int unsigned U_W = 26;
  localparam int unsigned F_W = 16;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned Q_W = 32;
  localparam int unsigned NU_W = 38;
  localparam logic signed [ADC_W-1:0] ADC_MAX = ADC_W'(2 ** (ADC_W - 1) - 1);
  localparam logic signed [ADC_W-1:0] ADC_MIN = ADC_W'(-(2 ** (ADC_W - 1)));
  localparam int signed RAIL_LEVEL = 33;

  // Largest offset of an accepted fit clock, 3/8 bit
  localparam int signed NU_LIMIT = 3 * 2 ** 17;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } cordic_t;

  // CORDIC angle steps, atan(2^-i) in units of 2^-13 turn
  localparam logic [ANGLE_W-1:0] ATAN[8] = '{
      13'd1024,
      13'd605,
      13'd319,
      13'd162,
      13'd81,
      13'd41,
      13'd20,
      13'd10
  };

  // Take one CORDIC iteration toward y = 0
  function automatic cordic_t rotate(cordic_t value, int unsigned i);
    cordic_t next;
    if (!value.y[CORDIC_W-1]) begin
      next.x = value.x + (value.y >>> i);
      next.y = value.y - (value.x >>> i);
      next.z = value.z + ATAN[i];
    end else begin
      next.x = value.x - (value.y >>> i);
      next.y = value.y + (value.x >>> i);
      next.z = value.z - ATAN[i];
    end
    return next;
  endfunction

  // Quadrature sums of one group of four samples
  typedef struct packed {
    logic signed [DIFF_W-1:0] i;
    logic signed [DIFF_W-1:0] q;
    logic [CLOCK_W-1:0]       e;
    logic [CLOCK_W-1:0]       r;
    logic                     shaped;
  } group_sum_t;

  function automatic logic [CLOCK_W-1:0] magnitude_of(logic signed [DIFF_W-1:0] value);
    return value[DIFF_W-1] ? CLOCK_W'(-value) : CLOCK_W'(value);
  endfunction

  // Take a rail sample at the mean magnitude of the clipped samples of a preamble read 6 dB
  // high, so that a clipped window reads close to its true level.
  function automatic logic signed [DIFF_W-1:0] extended(logic signed [ADC_W-1:0] sample);
    if (sample == ADC_MAX) return DIFF_W'(RAIL_LEVEL);
    if (sample == ADC_MIN) return DIFF_W'(-RAIL_LEVEL);
    return DIFF_W'(sample);
  endfunction

  function automatic group_sum_t group_sum(logic [3:0][ADC_W-1:0] data);
    logic signed [DIFF_W-1:0] w[4];
    group_sum_t sum;
    for (int n = 0; n < 4; n++) w[n] = extended(data[n]);
    sum.i = w[0] - w[2];
    sum.q = w[3] - w[1];
    sum.e = magnitude_of(sum.i) + magnitude_of(sum.q);
    sum.r = magnitude_of(w[0] + w[2]) + magnitude_of(w[1] + w[3]);

    // Pass a group whose R stays at noise against its E. A defect or a mark edge that starts in
    // the group lifts R before any flag is raised.
    sum.shaped = sum.e >= sum.r << 1;
    return sum;
  endfunction

  // Test one clock of GROUPS groups for the preamble pattern on its own
  function automatic logic clock_like(logic [CLOCK_W-1:0] e, logic [CLOCK_W-1:0] r,
                                      int unsigned groups);
    return e >= r + (r << 1) && e >= CLOCK_W'(3 * groups);
  endfunction

  // Zone frequency as phase from the coarse window centre to a clock. The span is below 2^12, so
  // the product is formed at its own width and cannot wrap.
  localparam int unsigned SPAN_W = INDEX_W + 4;

  function automatic logic signed [PHASE_W-1:0] prior_phase(
      logic signed [F_W-1:0] frequency, logic [INDEX_W:0] clocks, int unsigned window);
    logic signed [SPAN_W-1:0] span;
    logic signed [F_W+SPAN_W-1:0] product;
    span = $signed({2'b00, clocks, 1'b0}) + SPAN_W'(window - 1);
    product = frequency * span;
    return PHASE_W'(product >>> 1);
  endfunction

endpackage
