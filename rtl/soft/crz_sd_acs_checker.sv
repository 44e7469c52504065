// Path-metric spread check

module crz_sd_acs_checker
  import crz_pkg::*;
  import crz_sd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           primed,
    input logic [SD_STATES-1:0][PM_W-1:0] pm
);

  logic spread_ok;

  // Compare every pair of states
  always_comb begin
    spread_ok = 1'b1;
    for (int i = 0; i < SD_STATES; i++) begin
      for (int j = 0; j < SD_STATES; j++) begin
        logic [PM_W-1:0] diff;
        diff = pm[i] - pm[j];
        if (!diff[PM_W-1] && diff > PM_W'(SPREAD_MAX)) begin
          spread_ok = 1'b0;
        end
      end
    end
  end

  property metric_spread;
    @(posedge clk) disable iff (!rst_n) primed |-> spread_ok;
  endproperty

  assert property (metric_spread)
  else $error("crz_sd_acs: path-metric spread above %0d", SPREAD_MAX);

endmodule

`ifndef SYNTHESIS
bind crz_sd_acs crz_sd_acs_checker acs_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .primed(primed),
    .pm    (pm)
);
`endif
