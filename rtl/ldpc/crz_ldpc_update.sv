// APP update from the new check messages

module crz_ldpc_update
  import crz_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input  logic          [IDX_W-1:0]            index,
    input  crz_ldpc_chk_t [    Z-1:0]            state,
    input  logic          [    Z-1:0][APP_W-1:0] q,
    input  logic          [    Z-1:0]            hd_old,
    output logic          [    Z-1:0][APP_W-1:0] app,
    output logic          [    Z-1:0]            hd,
    output logic          [    Z-1:0]            flip
);

  localparam logic signed [APP_W:0] SUM_MAX = (APP_W + 1)'(APP_MAX);

  for (genvar i = 0; i < Z; i++) begin : g_lane
    logic signed [APP_W-1:0] q_value;
    logic        [CHK_W-1:0] mag;
    logic signed [  APP_W:0] message;
    logic signed [  APP_W:0] sum;
    logic signed [APP_W-1:0] app_value;

    assign q_value = q[i];
    assign mag = (index == state[i].idx) ? state[i].min2 : state[i].min1;

    // Add the new check message and saturate
    always_comb begin
      message = (state[i].sign ^ q_value[APP_W-1]) ? -$signed({4'b0, mag}) : $signed({4'b0, mag});
      sum = $signed({q_value[APP_W-1], q_value}) + message;
      if (sum > SUM_MAX) app_value = APP_W'(APP_MAX);
      else if (sum < -SUM_MAX) app_value = APP_W'(-APP_MAX);
      else app_value = APP_W'(sum);
    end

    assign app[i]  = app_value;
    assign hd[i]   = app_value[APP_W-1];
    assign flip[i] = app_value[APP_W-1] ^ hd_old[i];
  end

endmodule
