// Write path

module crz_write_path
  import crz_pkg::*;
  import crz_write_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           crz_cfg_if.unit                              cfg,
           crz_gate_if.dst                              gate,
           crz_axis_if.dst                              wr,
    output logic             [LANES-1:0]                wr_nrz,
    output logic             [LANES-1:0][PRECOMP_W-1:0] wr_precomp,
    output logic                                        wr_enable,
           crz_status_if.src                            status,
    output logic                                        release_bank_valid,
    output logic                                        release_bank,
    output logic                                        status_lost
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned WORD_COUNT_W = $clog2(SECTOR_WORDS + 1);
  localparam int unsigned OWED_W = 8;
  localparam int unsigned STATUS_DEPTH = 4;
  localparam int unsigned STATUS_COUNT_W = $clog2(STATUS_DEPTH + 1);
  localparam int unsigned ROW_RAM_ADDR_W = 1 + ROW_W;
  localparam int unsigned ROW_RAM_WORDS = 2 ** ROW_RAM_ADDR_W;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_READY,
    SLOT_BAD,
    SLOT_WRITE
  } slot_e;

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_FILL,
    IN_CRC,
    IN_DISCARD
  } input_e;

  logic chan_rst;

  assign chan_rst = cfg.chan_rst;

  // Slot and pairing state
  slot_e                     slot_state      [SLOTS];
  logic                      fill_ptr;
  logic                      gate_ptr;
  logic                      enc_slot;
  logic                      write_slot;
  input_e                    in_state;
  logic   [WORD_COUNT_W-1:0] word_count;
  logic   [      OWED_W-1:0] owed;

  logic                      accept;
  logic                      first_word;
  logic                      full_length;
  logic                      gate_event;
  logic                      gate_takes_fill;
  logic                      enc_word_valid;
  logic   [       AXI_W-1:0] enc_word_data;
  logic                      enc_abort;
  logic                      enc_busy;
  logic                      enc_done;
  logic   [       CRC_W-1:0] crc;

  // Accept data only when the packet has somewhere to go
  always_comb begin
    wr.tready = 1'b0;
    if (rst_n && !chan_rst) begin
      case (in_state)
        IN_IDLE: wr.tready = owed != '0 || (slot_state[fill_ptr] == SLOT_FREE && !enc_busy);
        IN_FILL, IN_DISCARD: wr.tready = 1'b1;
        default: wr.tready = 1'b0;
      endcase
    end
  end

  assign accept = wr.tvalid && wr.tready;
  assign first_word = accept && in_state == IN_IDLE && owed == '0;
  assign full_length = word_count == WORD_COUNT_W'(SECTOR_WORDS - 1);
  assign gate_event = gate.start || gate.ignore;
  assign gate_takes_fill = gate_event && slot_state[gate_ptr] == SLOT_FILL;

  // Feed data words, then the CRC word
  assign enc_word_valid = (in_state == IN_CRC && !gate_takes_fill) ||
      (accept && (first_word || in_state == IN_FILL));
  assign enc_word_data = in_state == IN_CRC ? crc : wr.tdata;

  crz_crc32 u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(first_word),
      .valid(accept && (first_word || in_state == IN_FILL)),
      .data (wr.tdata),
      .crc  (crc)
  );

  // Write status and bank release requests
  logic        push;
  crz_status_t push_status;
  logic        release_now;
  logic        release_bank_value;

  logic        ser_start;
  logic        ser_stop;
  logic        ser_busy;
  logic        ser_last;
  logic        write_bank;
  crz_status_t write_status;

  function automatic crz_status_t make_status(logic [SEQ_W-1:0] seq, logic [ZONE_W-1:0] zone,
                                              crz_result_e result);
    crz_status_t value;
    value        = '0;
    value.seq    = seq;
    value.zone   = zone;
    value.write  = 1'b1;
    value.result = result;
    return value;
  endfunction

  // Stop a write when its gate falls early
  assign ser_stop = chan_rst || (ser_busy && !gate.gate);

  // Pair gates with packets and sequence the slots
  always_comb begin
    push               = 1'b0;
    push_status        = make_status(gate.seq, gate.tag.zone, RESULT_UNDERRUN);
    release_now        = 1'b0;
    release_bank_value = gate.tag.bank;
    ser_start          = 1'b0;
    enc_abort          = 1'b0;

    if (chan_rst) begin
      enc_abort = 1'b1;
      if (slot_state[write_slot] == SLOT_WRITE) begin
        push               = 1'b1;
        push_status        = write_status;
        push_status.result = RESULT_ABORTED;
        release_now        = 1'b1;
        release_bank_value = write_bank;
      end
    end else if (gate_event) begin
      push = 1'b1;
      if (gate.ignore) push_status.result = gate.ignore_result;
      release_now = gate.start;
      case (slot_state[gate_ptr])
        SLOT_READY: begin
          if (gate.start) begin
            push        = 1'b0;
            release_now = 1'b0;
            ser_start   = 1'b1;
          end
        end
        SLOT_BAD: begin
          if (gate.start) push_status.result = RESULT_LENGTH_ERROR;
        end
        SLOT_FILL: begin
          enc_abort = 1'b1;
        end
        default: ;
      endcase
    end else if (slot_state[write_slot] == SLOT_WRITE && (ser_last || ser_stop)) begin
      push               = 1'b1;
      push_status        = write_status;
      push_status.result = ser_last ? RESULT_GOOD : RESULT_GATE_ERROR;
      release_now        = 1'b1;
      release_bank_value = write_bank;
    end

    if (in_state == IN_FILL && accept && !gate_takes_fill && (wr.tlast || full_length)) begin
      if (!(wr.tlast && full_length)) enc_abort = 1'b1;
    end else if (first_word && wr.tlast) begin
      enc_abort = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state[0] <= SLOT_FREE;
      slot_state[1] <= SLOT_FREE;
      fill_ptr      <= 1'b0;
      gate_ptr      <= 1'b0;
      enc_slot      <= 1'b0;
      write_slot    <= 1'b0;
      in_state      <= IN_IDLE;
      word_count    <= '0;
      owed          <= '0;
      write_bank    <= 1'b0;
      write_status  <= '0;
    end else if (chan_rst) begin
      slot_state[0] <= SLOT_FREE;
      slot_state[1] <= SLOT_FREE;
      fill_ptr      <= 1'b0;
      gate_ptr      <= 1'b0;
      owed          <= '0;
      if (in_state == IN_CRC) in_state <= IN_IDLE;
      else if (in_state == IN_FILL) in_state <= IN_DISCARD;
    end else begin
      // Settle the slot paired with a gate
      if (gate_event) begin
        case (slot_state[gate_ptr])
          SLOT_READY: begin
            gate_ptr <= !gate_ptr;
            if (gate.start) begin
              slot_state[gate_ptr] <= SLOT_WRITE;
              write_slot           <= gate_ptr;
              write_bank           <= gate.tag.bank;
              write_status         <= make_status(gate.seq, gate.tag.zone, RESULT_GOOD);
            end else begin
              slot_state[gate_ptr] <= SLOT_FREE;
            end
          end
          SLOT_BAD: begin
            gate_ptr             <= !gate_ptr;
            slot_state[gate_ptr] <= SLOT_FREE;
          end
          SLOT_FILL: begin
            gate_ptr             <= !gate_ptr;
            slot_state[gate_ptr] <= SLOT_FREE;
          end
          SLOT_FREE: begin
            if (owed != '1) owed <= owed + 1'b1;
          end
          default: ;
        endcase
      end

      // Free the slot of a finished or stopped write
      if (slot_state[write_slot] == SLOT_WRITE && (ser_last || ser_stop)) begin
        slot_state[write_slot] <= SLOT_FREE;
      end

      // Mark the encoded sector ready
      if (enc_done && slot_state[enc_slot] == SLOT_FILL &&
          !(gate_event && gate_ptr == enc_slot)) begin
        slot_state[enc_slot] <= SLOT_READY;
      end

      // Take packets in order
      case (in_state)
        IN_IDLE: begin
          if (accept && owed != '0) begin
            if (!(gate_event && slot_state[gate_ptr] == SLOT_FREE)) owed <= owed - 1'b1;
            else owed <= owed;
            if (!wr.tlast) in_state <= IN_DISCARD;
          end else if (first_word) begin
            enc_slot   <= fill_ptr;
            word_count <= WORD_COUNT_W'(1);
            if (wr.tlast) begin
              slot_state[fill_ptr] <= SLOT_BAD;
              fill_ptr             <= !fill_ptr;
            end else begin
              slot_state[fill_ptr] <= SLOT_FILL;
              in_state             <= IN_FILL;
            end
          end
        end
        IN_FILL: begin
          if (gate_takes_fill) begin
            fill_ptr <= !fill_ptr;
            if (accept && wr.tlast) in_state <= IN_IDLE;
            else in_state <= IN_DISCARD;
          end else if (accept) begin
            word_count <= word_count + 1'b1;
            if (wr.tlast && full_length) begin
              in_state <= IN_CRC;
            end else if (wr.tlast || full_length) begin
              slot_state[enc_slot] <= SLOT_BAD;
              fill_ptr             <= !fill_ptr;
              in_state             <= wr.tlast ? IN_IDLE : IN_DISCARD;
            end
          end
        end
        IN_CRC: begin
          fill_ptr <= !fill_ptr;
          in_state <= IN_IDLE;
        end
        default: begin
          if (accept && wr.tlast) in_state <= IN_IDLE;
        end
      endcase
    end
  end

  // Encoder
  logic                   code_we;
  logic [CODE_ADDR_W-1:0] code_waddr;
  logic [2*MOD_OUT_W-1:0] code_wdata;
  logic                   row_re;
  logic [      ROW_W-1:0] row_raddr;
  logic                   row_we;
  logic [      ROW_W-1:0] row_waddr;
  logic [     LDPC_Z-1:0] row_wdata;
  logic [     LDPC_Z-1:0] row_rdata;

  crz_write_encoder u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (enc_abort),
      .word_valid(enc_word_valid),
      .word_data (enc_word_data),
      .busy      (enc_busy),
      .done      (enc_done),
      .code_we   (code_we),
      .code_addr (code_waddr),
      .code_wdata(code_wdata),
      .row_re    (row_re),
      .row_raddr (row_raddr),
      .row_rdata (row_rdata),
      .row_we    (row_we),
      .row_waddr (row_waddr),
      .row_wdata (row_wdata)
  );

  // Sector buffer, one code RAM per slot. The last of the 1,025 pairs is kept in a register,
  // because a RAM of 1,025 words would take a fifth macro per slot for that one word.
  localparam int unsigned CODE_RAM_WORDS = CODE_WORDS - 1;
  localparam int unsigned CODE_RAM_ADDR_W = $clog2(CODE_RAM_WORDS);

  logic                   code_re;
  logic [CODE_ADDR_W-1:0] code_raddr;
  logic [2*MOD_OUT_W-1:0] code_rdata;
  logic [2*MOD_OUT_W-1:0] ram_rdata   [SLOTS];
  logic [2*MOD_OUT_W-1:0] last_pair   [SLOTS];
  logic                   write_last;
  logic                   read_last;
  logic                   read_last_q;

  assign write_last = code_waddr == CODE_ADDR_W'(CODE_RAM_WORDS);
  assign read_last  = code_raddr == CODE_ADDR_W'(CODE_RAM_WORDS);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic reading;

    assign reading = slot_state[s] == SLOT_WRITE;

    crz_ram_sp #(
        .WORDS(CODE_RAM_WORDS),
        .WIDTH(2 * MOD_OUT_W)
    ) u_code_ram (
        .clk  (clk),
        .en   (reading ? code_re && !read_last : code_we && !write_last && enc_slot == 1'(s)),
        .we   (!reading),
        .addr (reading ? CODE_RAM_ADDR_W'(code_raddr) : CODE_RAM_ADDR_W'(code_waddr)),
        .wdata(code_wdata),
        .rdata(ram_rdata[s])
    );

    always_ff @(posedge clk) begin
      if (code_we && write_last && enc_slot == 1'(s)) last_pair[s] <= code_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (code_re) read_last_q <= read_last;
  end

  assign code_rdata = read_last_q ? last_pair[write_slot] : ram_rdata[write_slot];

  // Row RAM, one region of syndrome rows per slot, each holding the slot's parity once it is
  // encoded. The encoder owns the read port whenever it reads, and the serializer waits.
  logic                      parity_re;
  logic                      parity_ready;
  logic [ PARITY_ADDR_W-1:0] parity_raddr;
  logic                      row_ram_re;
  logic [ROW_RAM_ADDR_W-1:0] row_ram_raddr;

  assign parity_ready = !row_re;
  assign row_ram_re = row_re || parity_re;
  assign row_ram_raddr = row_re ? {enc_slot, row_raddr} : {write_slot, parity_row(parity_raddr)};

  crz_ram_1r1w #(
      .WORDS(ROW_RAM_WORDS),
      .WIDTH(LDPC_Z)
  ) u_row_ram (
      .clk  (clk),
      .re   (row_ram_re),
      .raddr(row_ram_raddr),
      .rdata(row_rdata),
      .we   (row_we),
      .waddr({enc_slot, row_waddr}),
      .wdata(row_wdata)
  );

  // Serializer
  logic [7:0][PRECOMP_W-1:0] precomp_table;

  assign precomp_table = cfg.bank[write_bank].wr.precomp;

  crz_write_serializer #(
      .LANES(LANES)
  ) u_serializer (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (ser_start),
      .stop          (ser_stop),
      .precomp_table (precomp_table),
      .precomp_enable(cfg.glb.precomp_enable),
      .code_re       (code_re),
      .code_addr     (code_raddr),
      .code_rdata    (code_rdata),
      .parity_re     (parity_re),
      .parity_ready  (parity_ready),
      .parity_addr   (parity_raddr),
      .parity_rdata  (row_rdata),
      .busy          (ser_busy),
      .last          (ser_last),
      .wr_nrz        (wr_nrz),
      .wr_precomp    (wr_precomp),
      .wr_enable     (wr_enable)
  );

  // Status queue; a soft reset turns every queued status into ABORTED
  crz_status_t [  STATUS_DEPTH-1:0] status_queue;
  logic        [STATUS_COUNT_W-1:0] status_count;
  logic                             status_pop;
  logic                             status_drop;

  assign status_pop    = status.valid && status.ready;
  assign status.valid  = status_count != '0;
  assign status.status = status_queue[0];

  // Drop a status that finds the queue full; the gates can't be held back
  assign status_drop   = push && status_count == STATUS_COUNT_W'(STATUS_DEPTH) && !status_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_count <= '0;
      status_lost  <= 1'b0;
    end else begin
      status_count <= status_count - STATUS_COUNT_W'(status_pop)
          + STATUS_COUNT_W'(push && !status_drop);
      status_lost <= status_drop;
    end
  end

  always_ff @(posedge clk) begin
    crz_status_t [STATUS_DEPTH-1:0] next_queue;
    logic [STATUS_COUNT_W-1:0] tail;
    next_queue = status_queue;
    tail = status_count;
    if (status_pop) begin
      for (int i = 0; i < STATUS_DEPTH - 1; i++) next_queue[i] = next_queue[i+1];
      tail = tail - 1'b1;
    end
    if (chan_rst) begin
      for (int i = 0; i < STATUS_DEPTH; i++) next_queue[i].result = RESULT_ABORTED;
    end
    if (push && !status_drop) next_queue[tail[1:0]] = push_status;
    status_queue <= next_queue;
  end

  // Release the bank once per accepted gate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_bank_valid <= 1'b0;
      release_bank       <= 1'b0;
    end else begin
      release_bank_valid <= release_now;
      release_bank       <= release_bank_value;
    end
  end

endmodule
