// Decision and extrinsic output

module crz_ldpc_output
  import crz_pkg::*;
  import crz_ldpc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             in_valid,
    input  logic                             in_last,
    input  logic [LDPC_COL_W-1:0]            in_col,
    input  logic                             write_ext,
    input  logic [    LDPC_Z-1:0][APP_W-1:0] app,
    input  logic [    LDPC_Z-1:0][LLR_W-1:0] llr,
    output logic                             hd_valid,
    output logic                             ext_valid,
    output logic [LDPC_COL_W-1:0]            out_col,
    output logic [    LDPC_Z-1:0]            hd,
    output logic [    LDPC_Z-1:0][LLR_W-1:0] ext,
    output logic                             count_valid,
    output logic [          15:0]            corrected
);

  localparam int unsigned GROUPS = LDPC_Z / 8;

  logic [LDPC_Z-1:0]      differs;
  logic [GROUPS-1:0][3:0] group_count;
  logic [       7:0][5:0] partial_count;
  logic [       1:0][7:0] half_count;
  logic [       3:0]      stage_valid;
  logic [       4:0]      stage_last;

  localparam logic signed [APP_W:0] EXT_MAX = (APP_W + 1)'(LLR_MAX);

  // Form decisions and extrinsic values
  for (genvar i = 0; i < LDPC_Z; i++) begin : g_lane
    logic signed [APP_W-1:0] app_value;
    logic signed [LLR_W-1:0] channel;
    logic signed [  APP_W:0] difference;
    logic        [LLR_W-1:0] ext_value;

    assign app_value = app[i];
    assign channel   = (in_col == '0 && i < SHORTEN_BITS) ? LLR_W'(LLR_MAX) : llr[i];

    always_comb begin
      difference = $signed({app_value[APP_W-1], app_value}) -
          $signed({{(APP_W + 1 - LLR_W) {channel[LLR_W-1]}}, channel});
      if (difference > EXT_MAX) ext_value = LLR_W'(LLR_MAX);
      else if (difference < -EXT_MAX) ext_value = LLR_W'(-LLR_MAX);
      else ext_value = LLR_W'(difference);
    end

    always_ff @(posedge clk) begin
      hd[i] <= app_value[APP_W-1];
      ext[i] <= ext_value;
      differs[i] <= app_value[APP_W-1] ^ channel[LLR_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hd_valid <= 1'b0;
      ext_valid <= 1'b0;
      stage_valid <= '0;
      stage_last <= '0;
    end else begin
      hd_valid <= in_valid && (in_col < LDPC_COL_W'(LDPC_INFO_COLS));
      ext_valid <= in_valid && write_ext;
      stage_valid <= {stage_valid[2:0], in_valid};
      stage_last <= {stage_last[3:0], in_valid && in_last};
    end
  end

  always_ff @(posedge clk) begin
    out_col <= in_col;
  end

  // Count bits that differ from the channel decision
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [3:0] count;
      count = '0;
      for (int b = 0; b < 8; b++) count = count + 4'(differs[8*g+b]);
      group_count[g] <= count;
    end
    for (int p = 0; p < 8; p++) begin
      partial_count[p] <= 6'(group_count[4*p]) + 6'(group_count[4*p+1])
          + 6'(group_count[4*p+2]) + 6'(group_count[4*p+3]);
    end
    for (int h = 0; h < 2; h++) begin
      half_count[h] <= 8'(partial_count[4*h]) + 8'(partial_count[4*h+1])
          + 8'(partial_count[4*h+2]) + 8'(partial_count[4*h+3]);
    end
  end

  // Accumulate over the columns of one job
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      corrected <= '0;
    end else if (stage_valid[3]) begin
      corrected <= corrected + 16'(half_count[0]) + 16'(half_count[1]);
    end
  end

  assign count_valid = stage_last[4];

endmodule
