// Decision and extrinsic output

module crz_ldpc_output
  import crz_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             in_valid,
    input  logic                             in_last,
    input  logic [LDPC_COL_W-1:0]            in_col,
    input  logic                             write_ext,
    input  logic [         Z-1:0][APP_W-1:0] app,
    input  logic [         Z-1:0][LLR_W-1:0] llr,
    output logic                             hd_valid,
    output logic                             ext_valid,
    output logic [LDPC_COL_W-1:0]            out_col,
    output logic [         Z-1:0]            hd,
    output logic [         Z-1:0][LLR_W-1:0] ext,
    output logic                             count_valid,
    output logic [          15:0]            corrected
);

  localparam int unsigned GROUPS = Z / 8;
  localparam int unsigned PARTIALS = (GROUPS + 3) / 4;
  localparam int unsigned HALVES = (PARTIALS + 3) / 4;
  localparam int unsigned SHORTEN = shorten_bits(Z);

  logic [       Z-1:0]      differs;
  logic [  GROUPS-1:0][3:0] group_count;
  logic [PARTIALS-1:0][5:0] partial_count;
  logic [  HALVES-1:0][7:0] half_count;
  logic [        15:0]      half_total;
  logic [         3:0]      stage_valid;
  logic [         4:0]      stage_last;

  localparam logic signed [APP_W:0] EXT_MAX = (APP_W + 1)'(LLR_MAX);

  // Form decisions and extrinsic values
  for (genvar i = 0; i < Z; i++) begin : g_lane
    logic signed [APP_W-1:0] app_value;
    logic signed [LLR_W-1:0] channel;
    logic signed [  APP_W:0] difference;
    logic        [LLR_W-1:0] ext_value;

    assign app_value = app[i];
    assign channel   = (in_col == '0 && i < SHORTEN) ? LLR_W'(LLR_MAX) : llr[i];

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
    for (int p = 0; p < int'(PARTIALS); p++) begin
      logic [5:0] sum;
      sum = '0;
      for (int g = 4 * p; g < 4 * p + 4 && g < int'(GROUPS); g++) sum = sum + 6'(group_count[g]);
      partial_count[p] <= sum;
    end
    for (int h = 0; h < int'(HALVES); h++) begin
      logic [7:0] sum;
      sum = '0;
      for (int p = 4 * h; p < 4 * h + 4 && p < int'(PARTIALS); p++)
      sum = sum + 8'(partial_count[p]);
      half_count[h] <= sum;
    end
  end

  always_comb begin
    half_total = '0;
    for (int h = 0; h < int'(HALVES); h++) half_total = half_total + 16'(half_count[h]);
  end

  // Accumulate over the columns of one job
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      corrected <= '0;
    end else if (stage_valid[3]) begin
      corrected <= corrected + half_total;
    end
  end

  assign count_valid = stage_last[4];

endmodule
