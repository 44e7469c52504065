// Timing recovery loop

module crz_timing_loop
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           crz_cfg_if.unit                           cfg,
           crz_acq_est_if.timing                     est,
           crz_loop_err_if.timing                    err,
    output logic                  [PHASE_CODE_W-1:0] phase_code,
    output logic signed           [      FREQ_W-1:0] freq
);

  localparam int signed F_MAX = 2 ** 15 - 1;
  localparam int signed F_MIN = -(2 ** 15);
  localparam int unsigned FI_W = 24;
  localparam int unsigned F_W = 16;
  localparam int unsigned R_W = 21;
  localparam int unsigned U_W = 26;
  localparam int unsigned INC_W = 22;
  localparam int unsigned TERM_W = 26;
  localparam int unsigned PHASE_STEP_MAX = PHASE_STEP_PER_LANE * LANES;
  localparam int signed STEP = PHASE_STEP_MAX * 2 ** 13;
  localparam int unsigned GEAR_W = 9;
  localparam int unsigned GEAR_UPDATES = 384;
  localparam int unsigned GEAR_SECOND = 192;
  localparam int unsigned REFIT_CLOCKS = 12;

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

  logic signed [R_W-1:0] pending;
  logic signed [INC_W-1:0] target;
  logic signed [INC_W-1:0] increment;
  logic signed [R_W-1:0] excess;

  logic signed [19:0] fit_step;
  logic signed [INC_W-1:0] fit_increment;

  logic signed [PHASE_ACC_W-1:0] home_step;

  logic [GEAR_W-1:0] gear_left;
  logic [3:0] ki_geared;

  assign flush = !rst_n || cfg.chan_rst;
  assign frozen = cfg.glb.timing_freeze || (est.start ? est.start_frozen : est.sector_frozen);
  assign frequency = F_W'(integrator >>> 8);

  assign update = err.update;
  assign hold = err.hold;
  assign timing_error = err.timing_error;
  assign kp_shift = err.kp_shift;
  assign ki_shift = err.ki_shift;

  // Raise the integral gain after the fit, four times and then twice
  assign ki_geared = gear_left > GEAR_W'(GEAR_SECOND) ? (ki_shift > 4'd2 ? ki_shift - 4'd2 : 4'd0)
      : gear_left != '0 ? (ki_shift > 4'd1 ? ki_shift - 4'd1 : 4'd0) : ki_shift;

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
    integral <= (TERM_W'(timing_error) <<< 7) >>> ki_geared;
  end

  assign apply = term_valid && est.same_sector && !est.start && !frozen;

  // Take the turn of the coarse sums in place of the pending correction in its clock
  assign pending = est.coarse_step && !est.start ? R_W'($signed(est.coarse_turn)) <<< 17
      : remaining;

  // Move the phase by the frequency plus the proportional term or the pending correction
  assign target = INC_W'(frequency) + (apply ? proportional : INC_W'(pending));
  assign increment = target > INC_W'(STEP) ? INC_W'(STEP)
      : target < -INC_W'(STEP) ? -INC_W'(STEP) : target;
  assign excess = R_W'(target - increment);

  // Follow the fit target by the shorter way, at up to STEP per clock
  assign fit_step = est.fit_target - applied[19:0];
  assign fit_increment = INC_W'(fit_step) > INC_W'(STEP) ? INC_W'(STEP)
      : INC_W'(fit_step) < -INC_W'(STEP) ? -INC_W'(STEP) : INC_W'(fit_step);

  // Walk the phase home by the shorter way in a soft reset
  assign home_step = $signed(phase) > PHASE_ACC_W'(STEP) ? PHASE_ACC_W'(STEP)
      : $signed(phase) < -PHASE_ACC_W'(STEP) ? -PHASE_ACC_W'(STEP) : $signed(phase);

  // Update the loop state
  always_ff @(posedge clk) begin
    if (flush) begin
      // Only rst_n may clear the phase at once, because clk follows the phase code
      phase <= rst_n ? phase - home_step : '0;
      integrator <= '0;
      remaining <= '0;
      applied <= '0;
    end else if (!frozen) begin
      if (est.start) begin
        logic signed [FREQ_W-1:0] zone_frequency;
        zone_frequency = cfg.bank[est.start_bank].timing.freq_default;
        phase <= phase + PHASE_ACC_W'(increment);
        integrator <= zone_frequency > FREQ_W'(F_MAX) ? FI_W'(F_MAX) <<< 8
            : zone_frequency < FREQ_W'(F_MIN) ? FI_W'(F_MIN) <<< 8 : FI_W'(zone_frequency) <<< 8;
        remaining <= '0;
        applied <= applied + U_W'(increment);
      end else if (est.fit) begin
        phase <= phase + PHASE_ACC_W'(fit_increment);
        applied <= applied + U_W'(fit_increment);
        if (est.freq_load) begin
          integrator <= FI_W'($signed(est.freq_value)) <<< 8;
          remaining  <= '0;
        end
      end else begin
        phase <= phase + PHASE_ACC_W'(increment);
        applied <= applied + U_W'(increment);
        if (!apply) remaining <= excess;
        // A load after the fit comes from the second pass, REFIT_CLOCKS clocks after the first
        // load. It also makes up the phase that the first frequency left in those clocks.
        if (est.freq_load) begin
          integrator <= FI_W'($signed(est.freq_value)) <<< 8;
          remaining  <= (R_W'($signed(est.freq_value)) - R_W'(frequency)) * R_W'(REFIT_CLOCKS);
        end else if (apply) begin
          logic signed [TERM_W-1:0] next;
          next = TERM_W'(integrator) - integral;
          integrator <= next > TERM_W'(2 ** (FI_W - 1) - 1) ? FI_W'(2 ** (FI_W - 1) - 1)
              : next < -TERM_W'(2 ** (FI_W - 1)) ? FI_W'(-(2 ** (FI_W - 1))) : FI_W'(next);
        end
      end
    end
  end

  // Count the updates left in the raised gain
  always_ff @(posedge clk) begin
    if (flush || est.start) gear_left <= '0;
    else if (!frozen && est.freq_load) gear_left <= GEAR_W'(GEAR_UPDATES);
    else if (!frozen && !est.fit && apply && gear_left != '0) gear_left <= gear_left - 1'b1;
  end

  assign est.applied_code = applied[U_W-1:13];
  assign phase_code = phase[PHASE_ACC_W-1-:PHASE_CODE_W];
  assign freq = FREQ_W'(frequency);

endmodule
