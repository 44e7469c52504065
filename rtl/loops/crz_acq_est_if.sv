// Acquisition results from the estimator to the loops

interface crz_acq_est_if (
    input logic clk
);
  logic        start;
  logic        start_bank;
  logic        start_frozen;
  logic        sector_bank;
  logic        sector_frozen;
  logic        first;
  logic        second;
  logic [10:0] angle;
  logic [10:0] magnitude;
  logic        dd_ready;
  logic        same_sector;

  modport src(
      output start,
      output start_bank,
      output start_frozen,
      output sector_bank,
      output sector_frozen,
      output first,
      output second,
      output angle,
      output magnitude,
      output dd_ready,
      output same_sector
  );
  modport dst(
      input start,
      input start_bank,
      input start_frozen,
      input sector_bank,
      input sector_frozen,
      input first,
      input second,
      input angle,
      input magnitude,
      input dd_ready,
      input same_sector
  );
endinterface
