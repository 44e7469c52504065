// Decision-directed errors from the shared error unit to both loops

interface crz_loop_err_if (
    input logic clk
);
  import crz_pkg::*;

  logic                             update;
  logic                             hold;
  logic signed [TIMING_ERROR_W-1:0] timing_error;
  logic signed [  GAIN_ERROR_W-1:0] gain_error;
  logic        [               3:0] kp_shift;
  logic        [               3:0] ki_shift;
  logic        [               3:0] gain_shift;

  modport src(
      output update,
      output hold,
      output timing_error,
      output gain_error,
      output kp_shift,
      output ki_shift,
      output gain_shift
  );
  modport timing(input update, input hold, input timing_error, input kp_shift, input ki_shift);
  modport gain(input update, input hold, input gain_error, input gain_shift);
endinterface
