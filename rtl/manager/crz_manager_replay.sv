// Replay frame reader and a-priori buffer

module crz_manager_replay #(
    parameter int unsigned LANES = 8,
    parameter int unsigned Z = crz_pkg::LDPC_Z
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    crz_col_wr_if.dst ext,
    input logic start,
    input logic [1:0] start_llr_slot,
    input logic start_ap_slot,
    input logic start_zero_ap,
    input crz_pkg::crz_ctx_t start_ctx,
    input logic cut,
    output logic busy,
    output logic sample_en,
    output logic [$clog2((crz_pkg::FRAME_BITS+LANES-1)/LANES)-1:0] sample_addr,
    input logic [LANES-1:0][crz_pkg::EQ_W:0] sample_data,
    crz_frame_if.src replay,
    input logic erase_en,
    input logic erase_we,
    input logic erase_slot,
    input logic [crz_pkg::LDPC_COL_W-1:0] erase_col,
    input logic [Z-1:0][crz_pkg::LLR_W-1:0] erase_wdata,
    output logic [Z-1:0][crz_pkg::LLR_W-1:0] erase_rdata,
    output logic collision
);
  import crz_pkg::*;

  localparam int unsigned ADDR_W = $clog2((FRAME_BITS + LANES - 1) / LANES);
  localparam int unsigned FIELD_BITS = crz_manager_pkg::data_bits(Z);
  localparam int unsigned FIELD_BLOCKS = crz_manager_pkg::data_blocks(Z);
  localparam int unsigned FIELD_FRAME = crz_manager_pkg::frame_bits(Z);
  localparam int unsigned WORDS = (FIELD_FRAME + LANES - 1) / LANES;
  localparam int unsigned WORD_W = Z * LLR_W;
  localparam int unsigned LANE_W = $clog2(Z);
  localparam int unsigned SEGMENT = MOD_OUT_W + PARITY_GROUP;
  localparam int unsigned PARITY_END = (BLOCK_CODEWORDS - 1) * SEGMENT;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned FIFO_DEPTH = 4;

  // Hold the issue while a column is fetched where a few words can use up a whole column
  localparam bit REFILL_WAIT = Z < 4 * LANES;

  function automatic logic [BLOCK_BITS-1:0] parity_map();
    logic [BLOCK_BITS-1:0] map;
    for (int o = 0; o < int'(BLOCK_BITS); o++) begin
      map[o] = (o < int'(PARITY_END)) && ((o % int'(SEGMENT)) >= int'(MOD_OUT_W));
    end
    return map;
  endfunction

  localparam logic [BLOCK_BITS-1:0] PARITY_MAP = parity_map();

  typedef struct packed {
    logic                        first;
    logic                        last;
    logic [LANES-1:0][LLR_W-1:0] apriori;
    logic [LANES-1:0]            pad;
  } word_info_t;

  // A-priori macros
  logic        [APRIORI_SLOTS-1:0]                         ap_en;
  logic        [APRIORI_SLOTS-1:0]                         ap_we;
  logic        [APRIORI_SLOTS-1:0][LDPC_COL_W-1:0]         ap_addr;
  logic        [APRIORI_SLOTS-1:0][    WORD_W-1:0]         ap_rdata;
  logic        [APRIORI_SLOTS-1:0][    WORD_W-1:0]         ap_wdata;
  logic                                                    erase_read_slot;

  // Replay state
  logic                                                    running;
  logic                                                    loading;
  logic        [              2:0]                         load_step;
  logic        [              1:0]                         llr_slot;
  logic                                                    ap_slot;
  logic                                                    zero_ap;
  logic                                                    final_word;
  crz_ctx_t                                                ctx;
  logic        [       ADDR_W-1:0]                         word;
  logic signed [             10:0]                         phase;
  logic        [              7:0]                         block;
  logic signed [             16:0]                         data_base;

  // Column windows of the two streams
  logic        [            Z-1:0][     LLR_W-1:0]         info_cur;
  logic        [            Z-1:0][     LLR_W-1:0]         info_next;
  logic        [            Z-1:0][     LLR_W-1:0]         par_cur;
  logic        [            Z-1:0][     LLR_W-1:0]         par_next;
  logic        [       LANE_W-1:0]                         info_ptr;
  logic        [       LANE_W-1:0]                         par_ptr;
  logic        [   LDPC_COL_W-1:0]                         info_col;
  logic        [   LDPC_COL_W-1:0]                         par_col;
  logic                                                    info_need;
  logic                                                    par_need;
  logic                                                    fetch_valid;
  logic                                                    fetch_info;
  logic                                                    fetch_to_cur;

  // Issue stage
  logic                                                    issue;
  logic        [        LANES-1:0]                         lane_data;
  logic        [        LANES-1:0]                         lane_parity;
  logic        [        LANES-1:0][     LLR_W-1:0]         lane_apriori;
  logic        [      COUNT_W-1:0]                         info_used;
  logic        [      COUNT_W-1:0]                         par_used;
  logic                                                    issued;
  word_info_t                                              issued_info;

  // Output queue
  word_info_t  [   FIFO_DEPTH-1:0]                         fifo_info;
  logic        [   FIFO_DEPTH-1:0][     LANES-1:0][EQ_W:0] fifo_sample;
  logic        [              1:0]                         fifo_rd;
  logic        [              1:0]                         fifo_wr;
  logic        [              2:0]                         fifo_count;
  logic                                                    pop;

  // Write extrinsic columns and read them back
  always_comb begin
    collision = 1'b0;
    for (int s = 0; s < int'(APRIORI_SLOTS); s++) begin
      ap_we[s] = ext.valid && ext.slot == 1'(s);
      ap_en[s] = ap_we[s];
      ap_addr[s] = ext.col;
      ap_wdata[s] = ext.data;
      if (fetch_request_valid() && ap_slot == 1'(s)) begin
        collision = collision | ap_we[s];
        if (!ap_we[s]) begin
          ap_en[s]   = 1'b1;
          ap_addr[s] = fetch_request_col();
        end
      end

      // Erase engine, which owns the slot between the extrinsic write and the replay
      if (erase_en && erase_slot == 1'(s)) begin
        collision = collision | ap_en[s];
        ap_en[s] = 1'b1;
        ap_we[s] = erase_we;
        ap_addr[s] = erase_col;
        ap_wdata[s] = erase_wdata;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) erase_read_slot <= 1'b0;
    else if (erase_en) erase_read_slot <= erase_slot;
  end

  assign erase_rdata = ap_rdata[erase_read_slot];

  // Leave the a-priori macros alone for a replay with zero a-priori input
  function automatic logic fetch_request_valid();
    return !zero_ap && ((loading && load_step < 3'd4) || (running && (info_need || par_need)));
  endfunction

  function automatic logic [LDPC_COL_W-1:0] fetch_request_col();
    if (loading) begin
      case (load_step)
        3'd0: return LDPC_COL_W'(0);
        3'd1: return LDPC_COL_W'(1);
        3'd2: return LDPC_COL_W'(LDPC_INFO_COLS);
        default: return LDPC_COL_W'(LDPC_INFO_COLS + 1);
      endcase
    end
    return info_need ? info_col + LDPC_COL_W'(1) : par_col + LDPC_COL_W'(1);
  endfunction

  for (genvar s = 0; s < int'(APRIORI_SLOTS); s++) begin : g_slot
    crz_ram_sp #(
        .WORDS       (LDPC_COLS),
        .WIDTH       (WORD_W),
        .ALWAYS_MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .en   (ap_en[s]),
        .we   (ap_we[s]),
        .addr (ap_addr[s]),
        .wdata(ap_wdata[s]),
        .rdata(ap_rdata[s])
    );
  end

  // Classify the lanes of the next word
  always_comb begin
    info_used = '0;
    par_used  = '0;
    for (int i = 0; i < LANES; i++) begin
      int offset;
      int lane_block;
      int data_bit;
      logic [LANE_W:0] at;
      at = '0;
      offset = int'(phase) + i;
      lane_block = int'(block);
      if (offset >= int'(BLOCK_BITS)) begin
        offset = offset - int'(BLOCK_BITS);
        lane_block = lane_block + 1;
      end
      data_bit = int'(data_base) + i;
      lane_data[i] = (data_bit >= 0) && (data_bit < int'(FIELD_BITS));
      lane_parity[i] = lane_data[i] && (lane_block < int'(FIELD_BLOCKS)) && PARITY_MAP[9'(offset)];
      lane_apriori[i] = '0;
      if (lane_data[i] && lane_parity[i]) begin
        at = (LANE_W + 1)'(par_ptr) + (LANE_W + 1)'(par_used);
        if (!zero_ap)
          lane_apriori[i] = at[LANE_W] ? par_next[at[LANE_W-1:0]] : par_cur[at[LANE_W-1:0]];
        par_used = par_used + COUNT_W'(1);
      end else if (lane_data[i]) begin
        at = (LANE_W + 1)'(info_ptr) + (LANE_W + 1)'(info_used);
        if (!zero_ap)
          lane_apriori[i] = at[LANE_W] ? info_next[at[LANE_W-1:0]] : info_cur[at[LANE_W-1:0]];
        info_used = info_used + COUNT_W'(1);
      end
    end
  end

  assign issue = running && !loading && (32'(fifo_count) + 32'(issued) < FIFO_DEPTH - 1) &&
      !(REFILL_WAIT && (info_need || par_need || fetch_valid));
  assign final_word = (word == ADDR_W'(WORDS - 1)) || cut;
  assign sample_en = issue;
  assign sample_addr = word;
  assign pop = replay.valid && replay.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running <= 1'b0;
      loading <= 1'b0;
      load_step <= '0;
      llr_slot <= '0;
      ap_slot <= 1'b0;
      zero_ap <= 1'b0;
      ctx <= '0;
      word <= '0;
      phase <= '0;
      block <= '0;
      data_base <= '0;
      info_cur <= '0;
      info_next <= '0;
      par_cur <= '0;
      par_next <= '0;
      info_ptr <= '0;
      par_ptr <= '0;
      info_col <= '0;
      par_col <= '0;
      info_need <= 1'b0;
      par_need <= 1'b0;
      fetch_valid <= 1'b0;
      fetch_info <= 1'b0;
      fetch_to_cur <= 1'b0;
      issued <= 1'b0;
      issued_info <= '0;
    end else begin
      issued <= issue;
      fetch_valid <= fetch_request_valid();
      fetch_info <= loading ? (load_step < 3'd2) : info_need;
      fetch_to_cur <= loading && (load_step == 3'd0 || load_step == 3'd2);

      // Start a replay and preload both windows
      if (start && !running) begin
        running <= 1'b1;
        loading <= 1'b1;
        load_step <= '0;
        llr_slot <= start_llr_slot;
        ap_slot <= start_ap_slot;
        zero_ap <= start_zero_ap;
        ctx <= start_ctx;
        word <= '0;
        phase <= -11'(FRAME_LEAD);
        block <= '0;
        data_base <= -17'(FRAME_LEAD);
        info_ptr <= LANE_W'(crz_manager_pkg::shorten_bits(Z));
        par_ptr <= '0;
        info_col <= '0;
        par_col <= LDPC_COL_W'(LDPC_INFO_COLS);
        info_need <= 1'b0;
        par_need <= 1'b0;
      end
      if (loading) begin
        load_step <= load_step + 3'd1;
        if (load_step == 3'd5) loading <= 1'b0;
      end

      // Land fetched columns
      if (fetch_valid) begin
        if (fetch_info) begin
          if (fetch_to_cur) info_cur <= ap_rdata[ap_slot];
          else info_next <= ap_rdata[ap_slot];
        end else begin
          if (fetch_to_cur) par_cur <= ap_rdata[ap_slot];
          else par_next <= ap_rdata[ap_slot];
        end
      end
      if (running && !loading && info_need) info_need <= 1'b0;
      else if (running && !loading && par_need) par_need <= 1'b0;

      // Issue one word and move the windows
      if (issue) begin
        logic [LANE_W:0] info_end;
        logic [LANE_W:0] par_end;
        issued_info.first <= word == '0;
        issued_info.last <= final_word;
        issued_info.apriori <= lane_apriori;
        issued_info.pad <= '0;
        for (int i = 0; i < LANES; i++) begin
          issued_info.pad[i] <= (32'(word) * LANES + 32'(i)) >= FIELD_FRAME;
        end
        word <= word + ADDR_W'(1);
        data_base <= data_base + 17'(LANES);
        if (int'(phase) + int'(LANES) >= int'(BLOCK_BITS)) begin
          phase <= 11'(int'(phase) + int'(LANES) - int'(BLOCK_BITS));
          block <= block + 8'd1;
        end else begin
          phase <= 11'(int'(phase) + int'(LANES));
        end
        info_end = (LANE_W + 1)'(info_ptr) + (LANE_W + 1)'(info_used);
        par_end  = (LANE_W + 1)'(par_ptr) + (LANE_W + 1)'(par_used);
        info_ptr <= info_end[LANE_W-1:0];
        par_ptr  <= par_end[LANE_W-1:0];
        if (info_end[LANE_W]) begin
          info_cur  <= info_next;
          info_col  <= info_col + LDPC_COL_W'(1);
          info_need <= info_col + LDPC_COL_W'(2) < LDPC_COL_W'(LDPC_INFO_COLS);
        end
        if (par_end[LANE_W]) begin
          par_cur  <= par_next;
          par_col  <= par_col + LDPC_COL_W'(1);
          par_need <= par_col + LDPC_COL_W'(2) < LDPC_COL_W'(LDPC_COLS);
        end
        if (final_word) running <= 1'b0;
      end
    end
  end

  // Queue words with their samples
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fifo_info <= '0;
      fifo_sample <= '0;
      fifo_rd <= '0;
      fifo_wr <= '0;
      fifo_count <= '0;
    end else begin
      if (issued) begin
        fifo_info[fifo_wr] <= issued_info;
        fifo_sample[fifo_wr] <= sample_data;
        fifo_wr <= fifo_wr + 2'd1;
      end
      if (pop) fifo_rd <= fifo_rd + 2'd1;
      fifo_count <= fifo_count + 3'(issued) - 3'(pop);
    end
  end

  assign busy = running || issued || (fifo_count != '0);
  assign replay.valid = fifo_count != '0;
  assign replay.first = fifo_info[fifo_rd].first;
  assign replay.last = fifo_info[fifo_rd].last;
  assign replay.apriori = fifo_info[fifo_rd].apriori;
  assign replay.llr_slot = llr_slot;
  assign replay.ctx = ctx;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      replay.erase[i] = fifo_info[fifo_rd].pad[i] ? 1'b0 : fifo_sample[fifo_rd][i][EQ_W];
      replay.y[i] = fifo_info[fifo_rd].pad[i] ? '0 : fifo_sample[fifo_rd][i][EQ_W-1:0];
    end
  end

endmodule
