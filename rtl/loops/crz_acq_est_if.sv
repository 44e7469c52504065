// Acquisition results from the estimator to the loops

interface crz_acq_est_if (
    input logic clk
);
  logic        start;
  logic        start_bank;
  logic        start_frozen;
  logic        sector_frozen;
  logic        coarse_step;
  logic [ 3:0] coarse_turn;
  logic        fit;
  logic [19:0] fit_target;
  logic        freq_load;
  logic [15:0] freq_value;
  logic        gain_load;
  logic [ 7:0] gain_value;
  logic        dd_ready;
  logic        dd_settled;
  logic        same_sector;
  logic [12:0] applied_code;
  logic [ 7:0] gain_now;

  modport src(
      output start,
      output start_bank,
      output start_frozen,
      output sector_frozen,
      output coarse_step,
      output coarse_turn,
      output fit,
      output fit_target,
      output freq_load,
      output freq_value,
      output gain_load,
      output gain_value,
      output dd_ready,
      output dd_settled,
      output same_sector,
      input applied_code,
      input gain_now
  );
  modport dst(
      input start,
      input start_bank,
      input start_frozen,
      input sector_frozen,
      input fit,
      input fit_target,
      input freq_load,
      input freq_value,
      input gain_load,
      input gain_value,
      input dd_ready,
      input dd_settled,
      input same_sector
  );
  modport timing(
      input start,
      input start_bank,
      input start_frozen,
      input sector_frozen,
      input coarse_step,
      input coarse_turn,
      input fit,
      input fit_target,
      input freq_load,
      input freq_value,
      input same_sector,
      output applied_code
  );
  modport gain(
      input start,
      input start_bank,
      input start_frozen,
      input gain_load,
      input gain_value,
      input same_sector,
      output gain_now
  );
endinterface
