// Modulation code constraints

package crz_mod_pkg;

  import crz_pkg::MOD_OUT_W;

  // Word constraints
  localparam int unsigned MOD_MTR = 4;
  localparam int unsigned MOD_EDGE_ONES = 2;
  localparam int unsigned MOD_EDGE_ZEROS = 7;

  // Stream limits achieved by the codeword set
  localparam int unsigned MOD_LIMIT_MTR = 4;
  localparam int unsigned MOD_LIMIT_K = 14;
  localparam int unsigned MOD_LIMIT_I = 15;

  localparam int unsigned MOD_COUNT_W = MOD_OUT_W;
  localparam int unsigned MOD_RUN_W = 4;

  // Run code 0 is the empty prefix, 1..4 a run of that many ones, 5..12 a run of 1..8 zeros
  localparam int unsigned MOD_ZERO_BASE = MOD_MTR;
  localparam int unsigned MOD_ZERO_CAP = MOD_EDGE_ZEROS + 1;

  typedef struct packed {
    logic [MOD_RUN_W-1:0] run;
    logic                 seen_odd;
    logic                 seen_even;
  } crz_mod_state_t;

  localparam crz_mod_state_t MOD_STATE_START = '0;

  function automatic int unsigned mod_ones(logic [MOD_RUN_W-1:0] run);
    return (run <= MOD_RUN_W'(MOD_ZERO_BASE)) ? int'(run) : 0;
  endfunction

  function automatic int unsigned mod_zeros(logic [MOD_RUN_W-1:0] run);
    return (run > MOD_RUN_W'(MOD_ZERO_BASE)) ? int'(run) - MOD_ZERO_BASE : 0;
  endfunction

  // Check a bit against the run limits at position pos (0 is recorded first)
  function automatic logic mod_allow(int unsigned pos, logic [MOD_RUN_W-1:0] run, logic bit_value);
    if (bit_value) begin
      if (mod_ones(run) >= MOD_MTR) return 1'b0;
      if (mod_ones(run) == pos && pos >= MOD_EDGE_ONES) return 1'b0;
      return 1'b1;
    end
    if (mod_zeros(run) == pos && pos >= MOD_EDGE_ZEROS) return 1'b0;
    return 1'b1;
  endfunction

  // Advance the state by one bit at position pos
  function automatic crz_mod_state_t mod_next(int unsigned pos, crz_mod_state_t state,
                                              logic bit_value);
    crz_mod_state_t next;
    next = state;
    if (bit_value) begin
      next.run = MOD_RUN_W'(mod_ones(state.run) + 1);
      if (pos % 2 == 0) next.seen_even = 1'b1;
      else next.seen_odd = 1'b1;
    end else if (mod_zeros(state.run) >= MOD_ZERO_CAP) begin
      next.run = MOD_RUN_W'(MOD_ZERO_BASE + MOD_ZERO_CAP);
    end else begin
      next.run = MOD_RUN_W'(MOD_ZERO_BASE + mod_zeros(state.run) + 1);
    end
    return next;
  endfunction

  // Accept a complete word by its trailing runs and interleaves
  function automatic logic mod_accept(crz_mod_state_t state);
    return mod_ones(state.run) <= MOD_EDGE_ONES && mod_zeros(state.run) <= MOD_EDGE_ZEROS &&
        state.seen_even && state.seen_odd;
  endfunction

  localparam int unsigned MOD_ENC_LATENCY = MOD_OUT_W;

endpackage
