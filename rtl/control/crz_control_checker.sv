// APB and soft-reset checks of the register block

module crz_control_checker
  import crz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic chan_rst
);

  // Completer side
  property ready_in_access;
    @(posedge clk) disable iff (!rst_n) pready |-> psel && penable;
  endproperty

  property error_with_ready;
    @(posedge clk) disable iff (!rst_n) pslverr |-> pready && psel && penable;
  endproperty

  property bounded_wait;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> ##[0:2] pready;
  endproperty

  property quiet_in_reset;
    @(posedge clk) !rst_n |-> !pready;
  endproperty

  property soft_reset_length;
    @(posedge clk) disable iff (!rst_n) $rose(
        chan_rst
    ) |-> chan_rst [* CHAN_RESET_CLOCKS];
  endproperty

  // Requester side
  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  property stable_while_waiting;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    );
  endproperty

  assert property (ready_in_access)
  else $error("crz_control: pready outside an access phase");
  assert property (error_with_ready)
  else $error("crz_control: pslverr without pready");
  assert property (bounded_wait)
  else $error("crz_control: access waited more than two clocks");
  assert property (quiet_in_reset)
  else $error("crz_control: pready during reset");
  assert property (soft_reset_length)
  else $error("crz_control: soft reset shorter than CHAN_RESET_CLOCKS");
  assert property (setup_then_access)
  else $error("crz_control: setup phase not followed by an access phase");
  assert property (stable_while_waiting)
  else $error("crz_control: requester changed a transfer while waiting");

endmodule

`ifndef SYNTHESIS
bind crz_control crz_control_checker control_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .psel    (apb.psel),
    .penable (apb.penable),
    .pwrite  (apb.pwrite),
    .paddr   (apb.paddr),
    .pwdata  (apb.pwdata),
    .pready  (apb.pready),
    .pslverr (apb.pslverr),
    .chan_rst(cfg.chan_rst)
);
`endif
