// Timing recovery loop

module crz_timing_loop
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           crz_cfg_if.unit                           cfg,
           crz_acq_est_if.dst                        est,
           crz_loop_err_if.timing                    err,
    output logic                  [PHASE_CODE_W-1:0] phase_code,
    output logic signed           [      FREQ_W-1:0] freq
);

  localparam int unsigned WINDOW = 32 / LANES;
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW);
  localparam int LEAD_FIRST = 23 + int'(WINDOW);
  localparam int LEAD_SECOND = 25 + int'(WINDOW);
  localparam int DRIFT = LANES == 8 ? 12 : 16;
  localparam int DRIFT_GAP = LANES == 8 ? 24 : 64;
  localparam int RECIPROCAL = (2 ** 15 + DRIFT / 2) / DRIFT;
  localparam int RECIPROCAL_GAP = (2 ** 15 + DRIFT_GAP / 2) / DRIFT_GAP;
  localparam int LEAD_RECIPROCAL = (2 ** 15 * LEAD_SECOND + DRIFT / 2) / DRIFT;
  localparam int LEAD_RECIPROCAL_GAP = (2 ** 15 * LEAD_SECOND + DRIFT_GAP / 2) / DRIFT_GAP;
  localparam int unsigned PRODUCT_W = 40;
  localparam int unsigned NEW_W = 18;
  localparam int signed F_MAX = 2 ** 15 - 1;
  localparam int signed F_MIN = -(2 ** 15);
  localparam int unsigned FI_W = 24;
  localparam int unsigned F_W = 16;
  localparam int unsigned R_W = 21;
  localparam int unsigned U_W = 26;
  localparam int unsigned SUM_W = U_W + 3;
  localparam int unsigned INC_W = 22;
  localparam int unsigned TERM_W = 26;
  localparam int unsigned U_DEPTH = 9 + WINDOW;
  localparam int unsigned PHASE_STEP_MAX = PHASE_STEP_PER_LANE * LANES;
  localparam int signed STEP = PHASE_STEP_MAX * 2 ** 13;
  localparam int signed FREQUENCY_RANGE = 1536 * LANES;

  logic flush;
  logic frozen;

  logic update;
  logic hold;
  logic signed [TIMING_ERROR_W-1:0] timing_error;
  logic [3:0] kp_shift;
  logic [3:0] ki_shift;

  logic [PHASE_ACC_W-1:0] phase;
  logic signed [FI_W-1:0] integrator;
  logic signed [F_W-1:0] frequency;
  logic signed [R_W-1:0] remaining;
  logic signed [U_W-1:0] applied;

  logic signed [INC_W-1:0] proportional;
  logic signed [TERM_W-1:0] integral;
  logic term_valid;
  logic term_hold;
  logic apply;

  logic signed [INC_W-1:0] target;
  logic signed [INC_W-1:0] increment;
  logic signed [R_W-1:0] excess;

  logic signed [U_W-1:0] applied_history[U_DEPTH];
  logic signed [SUM_W-1:0] applied_sum;
  logic [19:0] applied_mean;
  logic [19:0] offset;
  logic [19:0] lead_first;

  logic load_first;
  logic [19:0] base_first;
  logic [19:0] reference;
  logic drift_valid;
  logic drift_gap;
  logic [19:0] drift;
  logic [19:0] base_second;
  logic load_second;
  logic signed [NEW_W-1:0] frequency_new;
  logic [19:0] lead_second;
  logic new_in_range;
  logic load_accept;

  assign flush = !rst_n || cfg.chan_rst;
  assign frozen = cfg.glb.timing_freeze || (est.start ? est.start_frozen : est.sector_frozen);
  assign frequency = F_W'(integrator >>> 8);

  assign update = err.update;
  assign hold = err.hold;
  assign timing_error = err.timing_error;
  assign kp_shift = err.kp_shift;
  assign ki_shift = err.ki_shift;

  // Scale the phase error for the proportional path and the frequency integrator
  always_ff @(posedge clk) begin
    if (flush) begin
      term_valid <= 1'b0;
      term_hold  <= 1'b0;
    end else begin
      term_valid <= update;
      term_hold  <= hold;
    end
    proportional <= INC_W'(-((TERM_W'(timing_error) <<< 3) >>> kp_shift));
    integral <= (TERM_W'(timing_error) <<< 7) >>> ki_shift;
  end

  assign apply = term_valid && est.same_sector && !est.start && !frozen;

  // Move the phase by the frequency plus the proportional term or the pending correction
  assign target = INC_W'(frequency) + (apply ? proportional : INC_W'(remaining));
  assign increment = target > INC_W'(STEP) ? INC_W'(STEP)
      : target < -INC_W'(STEP) ? -INC_W'(STEP) : target;
  assign excess = R_W'(target - increment);

  // Average the applied phase over the window that ends 6 clocks before the estimate
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int n = 0; n < U_DEPTH; n++) applied_history[n] <= '0;
      applied_sum <= '0;
    end else begin
      applied_history[0] <= applied;
      for (int n = 1; n < U_DEPTH; n++) applied_history[n] <= applied_history[n-1];
      applied_sum <= applied_sum + SUM_W'(applied_history[8]) - SUM_W'(applied_history[8+WINDOW]);
    end
  end

  assign applied_mean = 20'(applied_sum >>> WINDOW_SHIFT);
  assign offset = {~est.angle[10], est.angle[9:0], 9'b0} - applied_mean;

  always_ff @(posedge clk) begin
    lead_first <= 20'((32'(frequency) * LEAD_FIRST) >>> 1);
  end

  // Zero-phase start from the first window
  always_ff @(posedge clk) begin
    if (flush || est.start) load_first <= 1'b0;
    else load_first <= est.first;
    if (est.first) begin
      base_first <= offset + 20'(frequency) - lead_first;
      reference  <= offset;
    end
  end

  // Frequency from the drift since the first window, and a new zero-phase start
  always_ff @(posedge clk) begin
    if (flush || est.start) begin
      drift_valid <= 1'b0;
      load_second <= 1'b0;
    end else begin
      drift_valid <= est.second || est.third;
      load_second <= drift_valid;
    end
    if (est.second || est.third) begin
      drift_gap <= est.third;
      drift <= offset - reference;
      base_second <= offset + 20'(frequency);
    end
  end

  // Divide by the window distance through constant products
  always_ff @(posedge clk) begin
    if (drift_valid) begin
      logic signed [PRODUCT_W-1:0] wide;
      logic signed [PRODUCT_W-1:0] frequency_product;
      logic signed [PRODUCT_W-1:0] lead_product;
      wide = PRODUCT_W'($signed(drift));
      frequency_product = wide * -PRODUCT_W'(drift_gap ? RECIPROCAL_GAP : RECIPROCAL);
      lead_product = wide * PRODUCT_W'(drift_gap ? LEAD_RECIPROCAL_GAP : LEAD_RECIPROCAL);
      frequency_new <= NEW_W'(frequency_product >>> 15);
      lead_second   <= 20'(lead_product >>> 16);
    end
  end

  // Drop an estimate outside the frequency range of the build
  assign new_in_range = frequency_new <= NEW_W'(FREQUENCY_RANGE)
      && frequency_new >= -NEW_W'(FREQUENCY_RANGE);
  assign load_accept = load_second && new_in_range;

  // Update the loop state
  always_ff @(posedge clk) begin
    if (flush) begin
      phase <= '0;
      integrator <= '0;
      remaining <= '0;
      applied <= '0;
    end else if (!frozen) begin
      phase <= phase + PHASE_ACC_W'(increment);
      if (est.start) begin
        logic signed [FREQ_W-1:0] zone_frequency;
        zone_frequency = cfg.bank[est.start_bank].timing.freq_default;
        integrator <= zone_frequency > FREQ_W'(F_MAX) ? FI_W'(F_MAX) <<< 8
            : zone_frequency < FREQ_W'(F_MIN) ? FI_W'(F_MIN) <<< 8 : FI_W'(zone_frequency) <<< 8;
        remaining <= '0;
        applied <= '0;
      end else begin
        applied <= applied + U_W'(increment);
        if (load_first) begin
          remaining <= -R_W'($signed(base_first + 20'(applied)));
        end else if (load_accept) begin
          remaining  <= -R_W'($signed(base_second + lead_second + 20'(applied)));
          integrator <= FI_W'(frequency_new) <<< 8;
        end else if (!apply) begin
          remaining <= excess;
        end
        if (apply && !load_accept) begin
          logic signed [TERM_W-1:0] next;
          next = TERM_W'(integrator) - integral;
          integrator <= next > TERM_W'(2 ** (FI_W - 1) - 1) ? FI_W'(2 ** (FI_W - 1) - 1)
              : next < -TERM_W'(2 ** (FI_W - 1)) ? FI_W'(-(2 ** (FI_W - 1))) : FI_W'(next);
        end
      end
    end
  end

  assign phase_code = phase[PHASE_ACC_W-1-:PHASE_CODE_W];
  assign freq = FREQ_W'(frequency);

endmodule
