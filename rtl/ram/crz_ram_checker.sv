// RAM address checker

module crz_ram_checker #(
    parameter int unsigned WORDS = 64
) (
    input logic                     clk,
    input logic                     access,
    input logic [$clog2(WORDS)-1:0] addr
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

  // Only an array whose depth is not a power of two has addresses past its end
  if (WORDS < 2 ** ADDR_W) begin : g_partial
    logic armed;

    // Check only once the port has been idle, because the wrapper has no reset and its controls
    // are undefined until the reset of the unit that drives them has taken effect.
    initial armed = 1'b0;

    always @(posedge clk) begin
      if (!access) armed <= 1'b1;
    end

    assert property (@(posedge clk) disable iff (!armed) access |-> addr < ADDR_W'(WORDS));
  end

endmodule

`ifndef SYNTHESIS
bind crz_ram_sp crz_ram_checker #(
    .WORDS(WORDS)
) u_addr_checker (
    .clk   (clk),
    .access(en),
    .addr  (addr)
);

bind crz_ram_1r1w crz_ram_checker #(
    .WORDS(WORDS)
) u_read_addr_checker (
    .clk   (clk),
    .access(re),
    .addr  (raddr)
);

bind crz_ram_1r1w crz_ram_checker #(
    .WORDS(WORDS)
) u_write_addr_checker (
    .clk   (clk),
    .access(we),
    .addr  (waddr)
);
`endif
