// Accuracy and decision stream measurements

package crz_acc_dpi_pkg;

  // Decision stream of one read
  import "DPI-C" function void crz_acc_stream_clear();
  import "DPI-C" function void crz_acc_stream_push(
    input int lanes,
    input byte y[8],
    input byte unsigned x[8],
    input byte unsigned erase[8]
  );
  import "DPI-C" function real crz_acc_stream_mse(
    input int target[3],
    input int first,
    input int last
  );
  import "DPI-C" function int crz_acc_stream_errors(
    input int chan,
    input int origin,
    input int sector_position,
    input int first,
    input int unsigned words[64]
  );

  // Predictor training from the decision stream
  import "DPI-C" function int crz_acc_stream_train(
    input int chan,
    input int origin,
    input int sector_position,
    input int unsigned words[64]
  );
  import "DPI-C" function void crz_acc_stream_predictors(inout int unsigned words[64]);

  // Short accuracy comparison of the two chains
  import "DPI-C" function int crz_accuracy_check(
    input int seed,
    input int hold_loops
  );

  // Long run of the live model with every loop closed
  import "DPI-C" function int crz_acc_long_run(
    input int seed,
    input int lanes,
    input int sectors
  );

endpackage
