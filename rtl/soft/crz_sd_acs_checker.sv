// Path-metric spread check

module crz_sd_acs_checker
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned SPREAD_LIMIT = SPREAD_MAX
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           primed,
    input logic [SD_STATES-1:0][METRIC_W-1:0] pm
);

  logic spread_ok;

  // Compare every pair of states in both directions
  always_comb begin
    spread_ok = 1'b1;
    for (int i = 0; i < SD_STATES; i++) begin
      for (int j = i + 1; j < SD_STATES; j++) begin
        logic [METRIC_W-1:0] ahead;
        logic [METRIC_W-1:0] behind;
        ahead  = pm[i] - pm[j];
        behind = pm[j] - pm[i];
        if (ahead > METRIC_W'(SPREAD_LIMIT) && behind > METRIC_W'(SPREAD_LIMIT)) begin
          spread_ok = 1'b0;
        end
      end
    end
  end

  property metric_spread;
    @(posedge clk) disable iff (!rst_n) primed |-> spread_ok;
  endproperty

  assert property (metric_spread)
  else $error("crz_sd_acs: path-metric spread above %0d", SPREAD_LIMIT);

endmodule

`ifndef SYNTHESIS
bind crz_sd_acs crz_sd_acs_checker #(
    .METRIC_W(METRIC_W)
) acs_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .primed(primed),
    .pm    (pm)
);
`endif
