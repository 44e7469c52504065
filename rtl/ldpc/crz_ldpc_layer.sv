// Check-node layer datapath

module crz_ldpc_layer
  import crz_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic                                 in_first,
    input  logic                                 in_last,
    input  logic          [IDX_W-1:0]            in_index,
    input  logic                                 layer_valid,
    input  crz_ldpc_chk_t [    Z-1:0]            old_state,
    input  logic          [    Z-1:0]            old_qsign,
    input  logic          [    Z-1:0][APP_W-1:0] app,
    output logic                                 q_valid,
    output logic          [    Z-1:0][APP_W-1:0] q,
    output logic          [    Z-1:0]            q_sign,
    output logic          [    Z-1:0]            hd_old,
    output logic                                 final_valid,
    output crz_ldpc_chk_t [    Z-1:0]            final_state
);

  logic                        q_first;
  logic                        q_last;
  logic [IDX_W-1:0]            q_index;
  logic [    Z-1:0][MAG_W-1:0] q_mag;
  logic [    Z-1:0][MAG_W-1:0] min1;
  logic [    Z-1:0][MAG_W-1:0] min2;
  logic [    Z-1:0][IDX_W-1:0] min_index;
  logic [    Z-1:0]            sign_product;
  logic [    Z-1:0][MAG_W-1:0] next_min1;
  logic [    Z-1:0][MAG_W-1:0] next_min2;
  logic [    Z-1:0][IDX_W-1:0] next_index;
  logic [    Z-1:0]            next_sign;

  function automatic logic [CHK_W-1:0] normalize(input logic [MAG_W-1:0] mag);
    logic [MAG_W+1:0] scaled;
    scaled = ({2'b00, mag} + {1'b0, mag, 1'b0}) >> 2;
    return (scaled > (MAG_W + 2)'(CHK_MAX)) ? CHK_W'(CHK_MAX) : CHK_W'(scaled);
  endfunction

  // Subtract the old check message
  localparam logic signed [APP_W:0] SUM_MAX = (APP_W + 1)'(APP_MAX);

  for (genvar i = 0; i < Z; i++) begin : g_lane
    logic signed [APP_W-1:0] app_value;
    logic        [CHK_W-1:0] old_mag;
    logic signed [  APP_W:0] old_message;
    logic signed [  APP_W:0] difference;
    logic signed [APP_W-1:0] q_value;
    logic        [APP_W-1:0] q_abs;

    assign app_value = app[i];
    assign old_mag   = (in_index == old_state[i].idx) ? old_state[i].min2 : old_state[i].min1;

    always_comb begin
      old_message = '0;
      if (layer_valid) begin
        old_message = (old_state[i].sign ^ old_qsign[i]) ? -$signed({4'b0, old_mag}) :
            $signed({4'b0, old_mag});
      end
      difference = $signed({app_value[APP_W-1], app_value}) - old_message;
      if (difference > SUM_MAX) q_value = APP_W'(APP_MAX);
      else if (difference < -SUM_MAX) q_value = APP_W'(-APP_MAX);
      else q_value = APP_W'(difference);
      q_abs = q_value[APP_W-1] ? APP_W'(-q_value) : APP_W'(q_value);
    end

    // Register the variable-to-check message
    always_ff @(posedge clk) begin
      q[i] <= q_value;
      q_sign[i] <= q_value[APP_W-1];
      hd_old[i] <= app_value[APP_W-1];
      q_mag[i] <= (q_abs > APP_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : MAG_W'(q_abs);
    end

    // Update the two smallest magnitudes
    always_comb begin
      if (q_first) begin
        next_min1[i]  = q_mag[i];
        next_min2[i]  = MAG_W'(MAG_MAX);
        next_index[i] = q_index;
        next_sign[i]  = q_sign[i];
      end else begin
        next_min1[i]  = min1[i];
        next_min2[i]  = min2[i];
        next_index[i] = min_index[i];
        next_sign[i]  = sign_product[i] ^ q_sign[i];
        if (q_mag[i] < min1[i]) begin
          next_min1[i]  = q_mag[i];
          next_min2[i]  = min1[i];
          next_index[i] = q_index;
        end else if (q_mag[i] < min2[i]) begin
          next_min2[i] = q_mag[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (q_valid) begin
        min1[i] <= next_min1[i];
        min2[i] <= next_min2[i];
        min_index[i] <= next_index[i];
        sign_product[i] <= next_sign[i];
      end
    end

    assign final_state[i].min1 = normalize(next_min1[i]);
    assign final_state[i].min2 = normalize(next_min2[i]);
    assign final_state[i].idx  = next_index[i];
    assign final_state[i].sign = next_sign[i];
  end

  // Track the edge position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    q_first <= in_first;
    q_last  <= in_last;
    q_index <= in_index;
  end

  assign final_valid = q_valid && q_last;

endmodule
