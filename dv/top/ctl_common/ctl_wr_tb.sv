// Control, reset and write testbench

module ctl_wr_tb;
  parameter int unsigned LANES = 8;

  logic clk;
  crz_tb_if bus (.clk(clk));
  crz_tb_dut #(.LANES(LANES)) dut (.bus(bus));

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Benches that wait for their +bench name
  ctl_bench #(
      .LANES(LANES)
  ) u_ctl (
      .clk(clk),
      .bus(bus)
  );

  rst_bench #(
      .LANES(LANES)
  ) u_rst (
      .clk(clk),
      .bus(bus)
  );

  wr_back_to_back_bench #(
      .LANES(LANES)
  ) u_wr_back_to_back (
      .clk(clk),
      .bus(bus)
  );

  wr_errors_bench #(
      .LANES(LANES)
  ) u_wr_errors (
      .clk(clk),
      .bus(bus)
  );

  wr_status_bench #(
      .LANES(LANES)
  ) u_wr_status (
      .clk(clk),
      .bus(bus)
  );

  // Reject a run that selects no bench
  initial begin
    string name;
    if (!$value$plusargs("bench=%s", name)) name = "";
    if (!(name inside {"ctl", "rst", "wr_back_to_back", "wr_errors", "wr_status"})) begin
      $display("TEST FAILED: unknown bench '%s'", name);
      $finish;
    end
  end
endmodule
