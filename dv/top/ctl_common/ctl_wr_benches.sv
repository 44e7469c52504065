// Control, reset and write benches

module ctl_wr_benches #(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    crz_tb_if bus
);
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

  // Run the bench that +bench names under its clock limit
  initial begin
    string name;
    longint limit;
    int problems;

    if ($value$plusargs("bench=%s", name)) begin
      case (name)
        "ctl": limit = u_ctl.CLOCK_LIMIT;
        "rst": limit = u_rst.CLOCK_LIMIT;
        "wr_back_to_back": limit = u_wr_back_to_back.CLOCK_LIMIT;
        "wr_errors": limit = u_wr_errors.CLOCK_LIMIT;
        "wr_status": limit = u_wr_status.CLOCK_LIMIT;
        default: limit = 0;
      endcase

      if (limit == 0) $display("TEST FAILED: unknown bench '%s'", name);
      else
        fork
          begin
            case (name)
              "ctl": u_ctl.run_bench(problems);
              "rst": u_rst.run_bench(problems);
              "wr_back_to_back": u_wr_back_to_back.run_bench(problems);
              "wr_errors": u_wr_errors.run_bench(problems);
              default: u_wr_status.run_bench(problems);
            endcase
            if (problems == 0) $display("TEST PASSED");
            else $display("TEST FAILED: %0d problems", problems);
          end
          begin
            repeat (limit) @(posedge clk);
            $display("TEST FAILED: %s bench hung, clock limit of %0d reached", name, limit);
          end
        join_any
      $finish;
    end
  end
endmodule
