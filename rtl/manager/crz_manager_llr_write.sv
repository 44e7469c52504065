// Channel LLR de-interleaving writer

module crz_manager_llr_write #(
    parameter int unsigned LANES = 8,
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
           crz_llr_if.dst                             llr,
    output logic                                      info_we,
    output logic          [  1:0]                     info_slot,
    output logic          [  7:0]                     info_col,
    output logic          [Z-1:0][crz_pkg::LLR_W-1:0] info_data,
    output logic                                      parity_we,
    output logic          [  1:0]                     parity_slot,
    output logic          [  3:0]                     parity_col,
    output logic          [Z-1:0][crz_pkg::LLR_W-1:0] parity_data,
    output logic                                      done,
    output logic          [  1:0]                     done_slot
);
  import crz_pkg::*;

  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned SHORTEN = LDPC_SHORTEN * Z / LDPC_Z;
  localparam int unsigned FIELD_BITS = LDPC_COLS * Z - SHORTEN;
  localparam int unsigned FIELD_BLOCKS = BLOCKS * Z / LDPC_Z;
  localparam int unsigned SEGMENT = MOD_OUT_W + PARITY_GROUP;
  localparam int unsigned PARITY_END = (BLOCK_CODEWORDS - 1) * SEGMENT;
  localparam logic [LLR_W-1:0] KNOWN_ZERO = LLR_W'(LLR_MAX);

  // Parity positions inside one block
  function automatic logic [BLOCK_BITS-1:0] parity_map();
    logic [BLOCK_BITS-1:0] map;
    for (int o = 0; o < int'(BLOCK_BITS); o++) begin
      map[o] = (o < int'(PARITY_END)) && ((o % int'(SEGMENT)) >= int'(MOD_OUT_W));
    end
    return map;
  endfunction

  localparam logic [BLOCK_BITS-1:0] PARITY_MAP = parity_map();

  // Position in the recorded stream
  logic [        8:0]            phase;
  logic [        7:0]            block;
  logic [       15:0]            data_count;
  logic [  LANES-1:0]            lane_valid;
  logic [  LANES-1:0]            lane_parity;

  // Stage one
  logic                          a_valid;
  logic                          a_first;
  logic                          a_last;
  logic [        1:0]            a_slot;
  logic [  LANES-1:0]            a_info;
  logic [  LANES-1:0]            a_par;
  logic [  LANES-1:0][LLR_W-1:0] a_llr;

  // Stage two
  logic                          b_valid;
  logic                          b_first;
  logic                          b_last;
  logic [        1:0]            b_slot;
  logic [  LANES-1:0][LLR_W-1:0] b_info;
  logic [  LANES-1:0][LLR_W-1:0] b_par;
  logic [COUNT_W-1:0]            b_info_count;
  logic [COUNT_W-1:0]            b_par_count;
  logic [       15:0]            b_info_pos;
  logic [       15:0]            b_par_pos;
  logic [       15:0]            info_pos;
  logic [       15:0]            par_pos;
  logic [  LANES-1:0][LLR_W-1:0] info_pack;
  logic [  LANES-1:0][LLR_W-1:0] par_pack;
  logic [COUNT_W-1:0]            info_count;
  logic [COUNT_W-1:0]            par_count;

  // Stage three
  logic [      Z-1:0][LLR_W-1:0] info_stage;
  logic [      Z-1:0][LLR_W-1:0] par_stage;
  logic [      Z-1:0][LLR_W-1:0] info_merge;
  logic [      Z-1:0][LLR_W-1:0] par_merge;
  logic [      Z-1:0][LLR_W-1:0] info_column;
  logic [      Z-1:0][LLR_W-1:0] par_column;
  logic                          info_wrap;
  logic                          par_wrap;
  logic                          c_last;
  logic [        1:0]            c_slot;

  // Classify the lanes of this clock
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [9:0] offset;
      logic [7:0] lane_block;
      offset = 10'(llr.first ? 9'd0 : phase) + 10'(i);
      lane_block = llr.first ? 8'd0 : block;
      if (offset >= 10'(BLOCK_BITS)) begin
        offset = offset - 10'(BLOCK_BITS);
        lane_block = block + 8'd1;
      end
      lane_valid[i]  = (llr.first ? 16'(i) : data_count + 16'(i)) < 16'(FIELD_BITS);
      lane_parity[i] = (lane_block < 8'(FIELD_BLOCKS)) && PARITY_MAP[9'(offset)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase <= '0;
      block <= '0;
      data_count <= '0;
      a_valid <= 1'b0;
      a_first <= 1'b0;
      a_last <= 1'b0;
      a_slot <= '0;
      a_info <= '0;
      a_par <= '0;
      a_llr <= '0;
    end else begin
      a_valid <= llr.valid;
      a_first <= llr.valid && llr.first;
      a_last  <= llr.valid && llr.last;
      if (llr.valid) begin
        logic [9:0] next_phase;
        next_phase = 10'(llr.first ? 9'd0 : phase) + 10'(LANES);
        if (next_phase >= 10'(BLOCK_BITS)) begin
          phase <= 9'(next_phase - 10'(BLOCK_BITS));
          block <= (llr.first ? 8'd0 : block) + 8'd1;
        end else begin
          phase <= 9'(next_phase);
          block <= llr.first ? 8'd0 : block;
        end
        data_count <= (llr.first ? 16'd0 : data_count) + 16'(LANES);
        a_slot <= llr.llr_slot;
        a_info <= lane_valid & ~lane_parity;
        a_par <= lane_valid & lane_parity;
        a_llr <= llr.llr;
      end
    end
  end

  // Pack each stream to the low lanes
  always_comb begin
    info_pack  = '0;
    par_pack   = '0;
    info_count = '0;
    par_count  = '0;
    for (int i = 0; i < LANES; i++) begin
      if (a_info[i]) begin
        info_pack[info_count] = a_llr[i];
        info_count = info_count + COUNT_W'(1);
      end
      if (a_par[i]) begin
        par_pack[par_count] = a_llr[i];
        par_count = par_count + COUNT_W'(1);
      end
    end
  end

  assign info_pos = a_first ? 16'(SHORTEN) : b_info_pos + 16'(b_info_count);
  assign par_pos  = a_first ? 16'd0 : b_par_pos + 16'(b_par_count);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      b_valid <= 1'b0;
      b_first <= 1'b0;
      b_last <= 1'b0;
      b_slot <= '0;
      b_info <= '0;
      b_par <= '0;
      b_info_count <= '0;
      b_par_count <= '0;
      b_info_pos <= '0;
      b_par_pos <= '0;
    end else begin
      b_valid <= a_valid;
      b_first <= a_first;
      b_last  <= a_last;
      if (a_valid) begin
        b_slot <= a_slot;
        b_info <= info_pack;
        b_par <= par_pack;
        b_info_count <= info_count;
        b_par_count <= par_count;
        b_info_pos <= info_pos;
        b_par_pos <= par_pos;
      end
    end
  end

  // Merge into the column being filled
  always_comb begin
    logic [LANE_W-1:0] info_low;
    logic [LANE_W-1:0] par_low;
    info_low = b_info_pos[LANE_W-1:0];
    par_low = b_par_pos[LANE_W-1:0];
    info_merge = b_first ? {Z{KNOWN_ZERO}} : info_stage;
    par_merge = par_stage;
    info_column = info_merge;
    par_column = par_merge;
    for (int e = 0; e < int'(Z); e++) begin
      logic [LANE_W-1:0] info_k;
      logic [LANE_W-1:0] par_k;
      info_k = LANE_W'(e) - info_low;
      par_k  = LANE_W'(e) - par_low;
      if (b_valid && 9'(info_k) < 9'(b_info_count)) begin
        info_merge[e] = b_info[info_k[$clog2(LANES)-1:0]];
        if (LANE_W'(e) >= info_low) info_column[e] = b_info[info_k[$clog2(LANES)-1:0]];
      end
      if (b_valid && 9'(par_k) < 9'(b_par_count)) begin
        par_merge[e] = b_par[par_k[$clog2(LANES)-1:0]];
        if (LANE_W'(e) >= par_low) par_column[e] = b_par[par_k[$clog2(LANES)-1:0]];
      end
    end
    info_wrap = b_valid && (9'(info_low) + 9'(b_info_count) >= 9'(Z));
    par_wrap  = b_valid && (9'(par_low) + 9'(b_par_count) >= 9'(Z));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      info_stage <= '0;
      par_stage <= '0;
      info_we <= 1'b0;
      info_slot <= '0;
      info_col <= '0;
      info_data <= '0;
      parity_we <= 1'b0;
      parity_slot <= '0;
      parity_col <= '0;
      parity_data <= '0;
      c_last <= 1'b0;
      c_slot <= '0;
      done <= 1'b0;
      done_slot <= '0;
    end else begin
      if (b_valid) begin
        info_stage <= info_merge;
        par_stage  <= par_merge;
      end
      info_we <= info_wrap;
      info_slot <= b_slot;
      info_col <= 8'(b_info_pos >> LANE_W);
      info_data <= info_column;
      parity_we <= par_wrap;
      parity_slot <= b_slot;
      parity_col <= 4'(b_par_pos >> LANE_W);
      parity_data <= par_column;
      c_last <= b_last;
      c_slot <= b_slot;
      done <= c_last;
      done_slot <= c_slot;
    end
  end

endmodule
