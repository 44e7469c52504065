// Sector statistics with snapshot and clear

module crz_control_stats
  import crz_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         status_valid,
    // The sequence number, zone and retained flag are not counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  crz_status_t                  status,
    // Overlaps and refusals are interrupt causes only
    input  crz_event_t                   events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         status_lost,
    input  logic                         rd_lost,
    input  logic                         snapshot,
    input  logic        [           5:0] read_index,
    output logic        [APB_DATA_W-1:0] read_data
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SCALARS = 14;
  localparam int unsigned BINS = 16;
  localparam int unsigned COUNTERS = SCALARS + BINS;
  localparam int unsigned HIST_BASE = 16;

  typedef enum int unsigned {
    STAT_READ,
    STAT_GOOD,
    STAT_UNCORRECTABLE,
    STAT_SYNC_MISS,
    STAT_OVERRUN,
    STAT_WRITE,
    STAT_UNDERRUN,
    STAT_DEFECT,
    STAT_ERASED,
    STAT_LOCAL_ITERS,
    STAT_SECOND_GLOBAL,
    STAT_CORRECTED,
    STAT_WR_STATUS_LOST,
    STAT_RD_STATUS_LOST
  } stat_e;

  logic [COUNTERS-1:0][15:0] increment;
  logic [COUNTERS-1:0][COUNT_W-1:0] count;
  logic [COUNTERS-1:0][COUNT_W-1:0] shadow;
  logic [COUNTERS-1:0][COUNT_W-1:0] visible;
  logic read_sector;
  logic decoded;
  logic [3:0] bin;

  // Decode what one status and the events add
  assign read_sector = status_valid && !status.write;
  assign decoded = read_sector
      && (status.result == RESULT_GOOD || status.result == RESULT_UNCORRECTABLE);
  assign bin = (status.local_iters > 6'd15) ? 4'd15 : status.local_iters[3:0];

  always_comb begin
    increment = '0;
    increment[STAT_READ] = 16'(read_sector);
    increment[STAT_GOOD] = 16'(read_sector && status.result == RESULT_GOOD);
    increment[STAT_UNCORRECTABLE] = 16'(read_sector && status.result == RESULT_UNCORRECTABLE);
    increment[STAT_SYNC_MISS] = 16'(read_sector && status.result == RESULT_SYNC_MISSED);
    increment[STAT_OVERRUN] = 16'(read_sector && status.result == RESULT_OVERRUN);
    increment[STAT_WRITE] = 16'(status_valid && status.write);
    increment[STAT_UNDERRUN] =
        16'(status_valid && status.write && status.result == RESULT_UNDERRUN);
    increment[STAT_DEFECT] = 16'(events.ta_event) + 16'(events.dropout_event);
    increment[STAT_ERASED] = read_sector ? 16'(status.erased_bits) : '0;
    increment[STAT_LOCAL_ITERS] = read_sector ? 16'(status.local_iters) : '0;
    increment[STAT_SECOND_GLOBAL] = 16'(read_sector && status.global_iters >= 2'd2);
    increment[STAT_CORRECTED] = read_sector ? status.corrected_bits : '0;
    increment[STAT_WR_STATUS_LOST] = 16'(status_lost);
    increment[STAT_RD_STATUS_LOST] = 16'(rd_lost);
    for (int b = 0; b < BINS; b++) increment[SCALARS+b] = 16'(decoded && bin == 4'(b));
  end

  // Add with saturation, and restart from this clock's increment on a snapshot
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [COUNT_W:0] sum;

    assign sum = {1'b0, count[i]} + (COUNT_W + 1)'(increment[i]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[i]  <= '0;
        shadow[i] <= '0;
      end else if (snapshot) begin
        count[i]  <= COUNT_W'(increment[i]);
        shadow[i] <= count[i];
      end else begin
        count[i] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // Show the counters while a snapshot is pending
  // The copy lands one clock after the write's access clock, but a read set up in that clock
  // must already return it. Selecting before the index keeps the paddr path as it was.
  assign visible = snapshot ? count : shadow;

  // Select a STAT register for the APB read
  always_comb begin
    read_data = '0;
    if (read_index < 6'(SCALARS)) read_data = visible[read_index];
    else if (read_index >= 6'(HIST_BASE) && read_index < 6'(HIST_BASE + BINS))
      read_data = visible[5'(SCALARS)+5'(read_index-6'(HIST_BASE))];
  end

endmodule
