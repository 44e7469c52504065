// Register block, zone tables and statistics

module crz_control
  import crz_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           crz_apb_if.completer      apb,
           crz_cfg_if.ctrl           cfg,
           crz_zone_ctl_if.ctrl      zone,
           crz_retain_if.ctrl        retain,
    input  crz_pkg::crz_loop_state_t loop_state,
    input  crz_pkg::crz_event_t      events,
           crz_status_if.mon         status,
    input  logic                     wr_status_lost,
    input  logic                     rd_status_lost,
    output logic                     irq
);

  localparam int unsigned IRQ_W = 14;
  localparam int unsigned USERS_W = 5;
  localparam int unsigned CHAN_COUNT_W = $clog2(CHAN_RESET_CLOCKS + 1);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_CONTROL = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_NEXT_ZONE = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_ZONE_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETRY = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETAIN_RELEASE = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_REDECODE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETAIN_STATUS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_CODES = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_FREQ = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_DC_OFFSET = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_EQ_TAP = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATS_CTRL = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT = 16'h0100;
  localparam logic [3:0] TABLE_PAGE = 4'h1;

  // Interrupt causes
  localparam int unsigned IRQ_UNCORRECTABLE = 0;
  localparam int unsigned IRQ_SYNC_MISSED = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_UNDERRUN = 3;
  localparam int unsigned IRQ_GATE_ERROR = 4;
  localparam int unsigned IRQ_GATE_OVERLAP = 5;
  localparam int unsigned IRQ_ABORTED = 6;
  localparam int unsigned IRQ_ZONE_NOT_READY = 7;
  localparam int unsigned IRQ_REDECODE_REFUSED = 8;
  localparam int unsigned IRQ_DEFECT = 9;
  localparam int unsigned IRQ_SNAPSHOT_DONE = 10;
  localparam int unsigned IRQ_ZONE_LOADED = 11;
  localparam int unsigned IRQ_WR_STATUS_LOST = 12;
  localparam int unsigned IRQ_RD_STATUS_LOST = 13;

  // APB transfer state
  logic                               armed;
  logic                               ready;
  logic                               table_wait;
  logic                               write_ok;
  logic            [  APB_DATA_W-1:0] read_data;
  logic                               read_error;
  logic                               prepare;
  logic                               complete;
  logic                               write_done;
  logic                               aligned;
  logic                               is_table;
  logic                               reg_hit;
  logic                               reg_writable;
  logic                               value_legal;
  logic            [  APB_DATA_W-1:0] reg_value;

  // Registers
  crz_global_t                        glb;
  logic            [CHAN_COUNT_W-1:0] chan_count;
  logic                               chan_active;
  logic            [      ZONE_W-1:0] next_zone;
  logic            [             2:0] retry_mode;
  logic            [       IRQ_W-1:0] irq_enable;
  logic            [       IRQ_W-1:0] irq_status;
  logic            [       IRQ_W-1:0] irq_set;
  logic                               release_cmd;
  logic                               redecode_cmd;
  logic            [       SEQ_W-1:0] redecode_seq;
  logic                               redecode_bank;
  logic            [      ZONE_W-1:0] redecode_zone;
  crz_retry_e                         redecode_retry;
  logic                               snapshot;

  // Sampled inputs
  logic                               status_fire;
  crz_status_t                        status_word;
  crz_event_t                         event_flags;
  logic                               status_lost_flag;
  logic                               rd_lost_flag;
  logic                               refused;
  crz_loop_state_t                    loop;
  logic                               retained;
  logic                               retain_busy;
  logic            [       SEQ_W-1:0] retained_seq;

  // Zone side
  logic                               table_read;
  logic                               table_write;
  logic            [    ZONE_W+6-1:0] table_addr;
  logic            [  APB_DATA_W-1:0] table_rdata;
  logic                               next_zone_write;
  logic            [     USERS_W-1:0] bank_users       [2];
  logic                               load_done;
  logic            [  APB_DATA_W-1:0] stat_data;

  // Decode the address of the current transfer
  assign aligned = (apb.paddr[1:0] == 2'b00);
  assign is_table = aligned && (apb.paddr[15:12] == TABLE_PAGE);
  assign table_addr = {apb.paddr[11:8], apb.paddr[7:2]};

  always_comb begin
    reg_hit = aligned;
    reg_writable = 1'b0;
    reg_value = '0;
    case (apb.paddr)
      ADDR_CONTROL: begin
        reg_writable = 1'b1;
        reg_value[5:0] = {
          glb.redecode_allowed,
          glb.precomp_enable,
          glb.dc_freeze,
          glb.timing_freeze,
          glb.gain_freeze,
          glb.eq_adapt
        };
        reg_value[8] = chan_active;
      end
      ADDR_NEXT_ZONE: begin
        reg_writable = 1'b1;
        reg_value[ZONE_W-1:0] = next_zone;
      end
      ADDR_ZONE_STATUS: begin
        reg_value[3:0] = zone.active_zone;
        reg_value[4] = zone.active_bank;
        reg_value[5] = zone.pending_valid;
        reg_value[6] = zone.pending_loading;
        reg_value[11:8] = zone.pending_zone;
        reg_value[16+:USERS_W] = bank_users[0];
        reg_value[24+:USERS_W] = bank_users[1];
      end
      ADDR_RETRY: begin
        reg_writable   = 1'b1;
        reg_value[2:0] = retry_mode;
      end
      ADDR_IRQ_ENABLE: begin
        reg_writable = 1'b1;
        reg_value[IRQ_W-1:0] = irq_enable;
      end
      ADDR_IRQ_STATUS: begin
        reg_writable = 1'b1;
        reg_value[IRQ_W-1:0] = irq_status;
      end
      ADDR_RETAIN_RELEASE, ADDR_REDECODE, ADDR_STATS_CTRL: reg_writable = 1'b1;
      ADDR_RETAIN_STATUS: begin
        reg_value[0] = retained;
        reg_value[1] = retain_busy;
        reg_value[31:16] = retained_seq;
      end
      ADDR_LOOP_CODES: begin
        reg_value[7:0]  = loop.gain_code;
        reg_value[14:8] = loop.phase_code;
      end
      ADDR_LOOP_FREQ: reg_value = APB_DATA_W'(loop.freq);
      ADDR_LOOP_DC_OFFSET: reg_value = APB_DATA_W'(loop.dc_offset);
      default: begin
        if (apb.paddr >= ADDR_EQ_TAP && apb.paddr < ADDR_EQ_TAP + 16'(4 * EQ_TAPS)) begin
          reg_value = APB_DATA_W'($signed(loop.eq_taps[apb.paddr[5:2]]));
        end else if (apb.paddr >= ADDR_STAT && apb.paddr < ADDR_STAT + 16'h0038) begin
          reg_value = stat_data;
        end else if (apb.paddr >= ADDR_STAT + 16'h0040 && apb.paddr < ADDR_STAT + 16'h0080) begin
          reg_value = stat_data;
        end else begin
          reg_hit = 1'b0;
        end
      end
    endcase
  end

  // Refuse retry codes above re-decode
  assign value_legal = (apb.paddr != ADDR_RETRY) || (apb.pwdata[2:0] <= 3'(RETRY_REDECODE));

  // Prepare read data and the response one clock ahead, so every APB output is a flop
  assign prepare = apb.psel && !armed;
  assign complete = apb.psel && apb.penable && apb.pready;
  assign write_done = complete && apb.pwrite && write_ok;
  assign table_read = rst_n && prepare && !apb.pwrite && is_table;
  assign table_write = write_done && is_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed      <= 1'b0;
      ready      <= 1'b0;
      table_wait <= 1'b0;
      write_ok   <= 1'b0;
      read_data  <= '0;
      read_error <= 1'b0;
    end else if (!apb.psel) begin
      armed      <= 1'b0;
      ready      <= 1'b0;
      table_wait <= 1'b0;
      read_error <= 1'b0;
    end else if (prepare) begin
      armed <= 1'b1;
      if (apb.pwrite) begin
        ready      <= 1'b1;
        write_ok   <= is_table || (reg_hit && reg_writable && value_legal);
        read_error <= !(is_table || (reg_hit && reg_writable && value_legal));
        read_data  <= '0;
      end else if (is_table) begin
        table_wait <= 1'b1;
      end else begin
        ready      <= 1'b1;
        read_error <= !reg_hit;
        read_data  <= reg_hit ? reg_value : '0;
      end
    end else if (table_wait) begin
      table_wait <= 1'b0;
      ready      <= 1'b1;
      read_data  <= table_rdata;
    end else if (complete) begin
      armed      <= 1'b0;
      ready      <= 1'b0;
      write_ok   <= 1'b0;
      read_error <= 1'b0;
    end
  end

  // Hold pready low in every reset clock, because the flops still show the old transfer
  assign apb.pready  = rst_n && ready;
  assign apb.prdata  = read_data;
  assign apb.pslverr = rst_n && read_error;

  // Write the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb            <= '0;
      chan_count     <= '0;
      chan_active    <= 1'b0;
      next_zone      <= '0;
      retry_mode     <= 3'(RETRY_NORMAL);
      irq_enable     <= '0;
      release_cmd    <= 1'b0;
      redecode_cmd   <= 1'b0;
      redecode_seq   <= '0;
      redecode_bank  <= 1'b0;
      redecode_zone  <= '0;
      redecode_retry <= RETRY_NORMAL;
      snapshot       <= 1'b0;
    end else begin
      release_cmd  <= 1'b0;
      redecode_cmd <= 1'b0;
      snapshot     <= 1'b0;
      if (chan_count != '0) begin
        chan_count  <= chan_count - 1'b1;
        chan_active <= (chan_count != CHAN_COUNT_W'(1));
      end

      if (write_done) begin
        case (apb.paddr)
          ADDR_CONTROL: begin
            glb.eq_adapt         <= apb.pwdata[0];
            glb.gain_freeze      <= apb.pwdata[1];
            glb.timing_freeze    <= apb.pwdata[2];
            glb.dc_freeze        <= apb.pwdata[3];
            glb.precomp_enable   <= apb.pwdata[4];
            glb.redecode_allowed <= apb.pwdata[5];
            if (apb.pwdata[8]) begin
              chan_count  <= CHAN_COUNT_W'(CHAN_RESET_CLOCKS);
              chan_active <= 1'b1;
            end
          end
          ADDR_NEXT_ZONE: next_zone <= apb.pwdata[ZONE_W-1:0];
          ADDR_RETRY: retry_mode <= apb.pwdata[2:0];
          ADDR_IRQ_ENABLE: irq_enable <= apb.pwdata[IRQ_W-1:0];
          ADDR_RETAIN_RELEASE: release_cmd <= apb.pwdata[0];
          ADDR_REDECODE: begin
            redecode_cmd <= apb.pwdata[0];
            // Take the bank that the next read gate would take, and the retry mode
            if (apb.pwdata[0]) begin
              redecode_seq   <= apb.pwdata[31:16];
              redecode_bank  <= zone.pending_valid ? ~zone.active_bank : zone.active_bank;
              redecode_zone  <= zone.pending_valid ? zone.pending_zone : zone.active_zone;
              redecode_retry <= crz_retry_e'(retry_mode);
            end
          end
          ADDR_STATS_CTRL: snapshot <= apb.pwdata[0];
          default: ;
        endcase
      end
    end
  end

  assign next_zone_write = write_done && (apb.paddr == ADDR_NEXT_ZONE);

  // Sample the status stream, events and live state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_fire      <= 1'b0;
      event_flags      <= '0;
      status_lost_flag <= 1'b0;
      rd_lost_flag     <= 1'b0;
      refused          <= 1'b0;
    end else begin
      status_fire      <= status.valid && status.ready;
      event_flags      <= events;
      status_lost_flag <= wr_status_lost;
      rd_lost_flag     <= rd_status_lost;
      refused          <= retain.refused;
    end
  end

  always_ff @(posedge clk) begin
    status_word  <= status.status;
    loop         <= loop_state;
    retained     <= retain.retained;
    retain_busy  <= retain.busy;
    retained_seq <= retain.retained_seq;
  end

  // Collect interrupt causes
  always_comb begin
    irq_set = '0;
    if (status_fire) begin
      case (status_word.result)
        RESULT_UNCORRECTABLE: irq_set[IRQ_UNCORRECTABLE] = !status_word.write;
        RESULT_SYNC_MISSED: irq_set[IRQ_SYNC_MISSED] = !status_word.write;
        RESULT_OVERRUN: irq_set[IRQ_OVERRUN] = !status_word.write;
        RESULT_UNDERRUN: irq_set[IRQ_UNDERRUN] = status_word.write;
        RESULT_GATE_ERROR, RESULT_LENGTH_ERROR: irq_set[IRQ_GATE_ERROR] = 1'b1;
        RESULT_GATE_OVERLAP: irq_set[IRQ_GATE_OVERLAP] = 1'b1;
        RESULT_ABORTED: irq_set[IRQ_ABORTED] = 1'b1;
        RESULT_ZONE_NOT_READY: irq_set[IRQ_ZONE_NOT_READY] = 1'b1;
        RESULT_REDECODE_REFUSED: irq_set[IRQ_REDECODE_REFUSED] = 1'b1;
        default: ;
      endcase
    end
    if (event_flags.gate_overlap) irq_set[IRQ_GATE_OVERLAP] = 1'b1;
    if (event_flags.redecode_refused || refused) irq_set[IRQ_REDECODE_REFUSED] = 1'b1;
    if (event_flags.ta_event || event_flags.dropout_event) irq_set[IRQ_DEFECT] = 1'b1;
    if (snapshot) irq_set[IRQ_SNAPSHOT_DONE] = 1'b1;
    if (load_done) irq_set[IRQ_ZONE_LOADED] = 1'b1;
    if (status_lost_flag) irq_set[IRQ_WR_STATUS_LOST] = 1'b1;
    if (rd_lost_flag) irq_set[IRQ_RD_STATUS_LOST] = 1'b1;
  end

  // A cause raised in the clock of its clear stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else if (write_done && apb.paddr == ADDR_IRQ_STATUS) begin
      irq_status <= (irq_status & ~apb.pwdata[IRQ_W-1:0]) | irq_set;
    end else begin
      irq_status <= irq_status | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Every write writes the whole word, so the strobes and protection bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic ignored_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ignored_inputs = ^{apb.pstrb, apb.pprot};

  // Drive the channel configuration
  assign cfg.glb = glb;
  assign cfg.chan_rst = chan_active;
  assign zone.retry = crz_retry_e'(retry_mode);
  assign retain.release_cmd = release_cmd;
  assign retain.redecode_cmd = redecode_cmd;
  assign retain.redecode_seq = redecode_seq;
  assign retain.redecode_bank = redecode_bank;
  assign retain.redecode_zone = redecode_zone;
  assign retain.redecode_retry = redecode_retry;

  crz_control_zones #(
      .USERS_W(USERS_W)
  ) u_zones (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_rst        (cfg.chan_rst),
      .table_read      (table_read),
      .table_write     (table_write),
      .table_addr      (table_addr),
      .table_wdata     (apb.pwdata),
      .table_rdata     (table_rdata),
      .next_zone_write (next_zone_write),
      .next_zone       (apb.pwdata[ZONE_W-1:0]),
      .take            (zone.take),
      .release_fmt     (zone.release_fmt),
      .release_fmt_bank(zone.release_fmt_bank),
      .release_wr      (zone.release_wr),
      .release_wr_bank (zone.release_wr_bank),
      .active_bank     (zone.active_bank),
      .active_zone     (zone.active_zone),
      .pending_valid   (zone.pending_valid),
      .pending_zone    (zone.pending_zone),
      .pending_loading (zone.pending_loading),
      .bank_users      (bank_users),
      .load_done       (load_done),
      .bank            (cfg.bank)
  );

  crz_control_stats u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_valid(status_fire),
      .status      (status_word),
      .events      (event_flags),
      .status_lost (status_lost_flag),
      .rd_lost     (rd_lost_flag),
      .snapshot    (snapshot),
      .read_index  (apb.paddr[7:2]),
      .read_data   (stat_data)
  );

endmodule
