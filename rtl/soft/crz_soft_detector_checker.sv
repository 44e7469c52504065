// Soft detector port checks

module crz_soft_detector_checker
  import crz_pkg::*;
  import crz_sd_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter bit          LIVE  = 1
) (
    input logic       clk,
    input logic       rst_n,
    // The replay-only instance has no live stream to check
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       live_valid,
    input logic       live_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] conflict,
    input logic [1:0] length_error,
    input logic [1:0] out_valid,
    input logic [1:0] out_first,
    input logic [1:0] out_last
);

  localparam int unsigned LLR_ROWS = (DATA_BITS + LANES - 1) / LANES;
  localparam int unsigned COUNT_W = $clog2(LLR_ROWS + 1);
  localparam int unsigned WINDOW_ROWS = WIN_PAYLOAD / LANES;

  // Count output rows of each sector
  logic [1:0][COUNT_W-1:0] rows;
  logic [1:0]              in_sector;

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n) begin
        rows[s] <= '0;
        in_sector[s] <= 1'b0;
      end else if (out_valid[s]) begin
        if (out_last[s]) begin
          in_sector[s] <= 1'b0;
        end else if (out_first[s]) begin
          in_sector[s] <= 1'b1;
        end
        rows[s] <= out_first[s] ? COUNT_W'(1) : rows[s] + 1'b1;
      end
    end
  end

  function automatic logic sector_length(input logic [COUNT_W-1:0] count);
    return count == COUNT_W'(LLR_ROWS) ||
        (count < COUNT_W'(LLR_ROWS) && count % COUNT_W'(WINDOW_ROWS) == '0);
  endfunction

  if (LIVE) begin : g_live
    property live_never_waits;
      @(posedge clk) disable iff (!rst_n) live_valid |-> live_ready;
    endproperty

    assert property (live_never_waits)
    else $error("crz_soft_detector: live frame held");
  end

  for (genvar s = 0; s < 2; s++) begin : g_source
    property store_free;
      @(posedge clk) disable iff (!rst_n) !conflict[s];
    endproperty

    property frame_length;
      @(posedge clk) disable iff (!rst_n) !length_error[s];
    endproperty

    // A short sector ends on a whole window
    property sector_rows;
      @(posedge clk) disable iff (!rst_n) out_valid[s] && out_last[s] |-> sector_length(
          out_first[s] ? COUNT_W'(1) : rows[s] + 1'b1
      );
    endproperty

    property rows_inside;
      @(posedge clk) disable iff (!rst_n) out_valid[s] && !out_first[s] |-> in_sector[s];
    endproperty

    assert property (store_free)
    else $error("crz_soft_detector: source %0d window found its store in use", s);
    assert property (frame_length)
    else $error("crz_soft_detector: source %0d frame runs past its last sample", s);
    assert property (sector_rows)
    else $error("crz_soft_detector: source %0d sector ends between windows", s);
    assert property (rows_inside)
    else $error("crz_soft_detector: source %0d LLRs outside a sector", s);
  end

endmodule

`ifndef SYNTHESIS
bind crz_soft_detector crz_soft_detector_checker #(
    .LANES(LANES),
    .LIVE (LIVE)
) detector_checker (
    .clk         (clk),
    .rst_n       (unit_rst_n),
    .live_valid  (frame_valid[0]),
    .live_ready  (live.ready),
    .conflict    ({src_conflict[1], src_conflict[0]}),
    .length_error({src_length_error[1], src_length_error[0]}),
    .out_valid   ({src_out_valid[1], src_out_valid[0]}),
    .out_first   ({src_out_first[1], src_out_first[0]}),
    .out_last    ({src_out_last[1], src_out_last[0]})
);
`endif
