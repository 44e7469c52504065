// Top-level testbench environment

package crz_tb_pkg;
  import crz_pkg::*;
  import crz_tb_dpi_pkg::*;

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_ZONE = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_ZONE_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_ZONE_TABLE = 16'h1000;
  localparam int CONTROL_PRECOMP_ENABLE = 4;
  localparam int CONTROL_CHAN_RESET = 8;
  localparam int ZONE_STATUS_LOADING = 6;
  localparam int ZONE_WORDS = 30;
  localparam int ZONE_WORD_PRECOMP = 29;
  localparam logic [31:0] ZONE_DEFAULTS[ZONE_WORDS] = '{
      32'h00FF_0008,
      32'h0000_0810,
      32'h0,
      32'h0,
      32'h0,
      32'h0000_0080,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0000_0008,
      32'h0000_0121,
      32'h0EEE_8480,
      32'h0,
      32'h0000_6161,
      32'h0040_0000,
      32'h0040_0000,
      32'h0040_0000,
      32'h0040_0000,
      32'h0040_0000,
      32'h0040_0000,
      32'h0040_0000,
      32'h0040_0000,
      32'h0000_0004,
      32'h0020_1804,
      32'h0000_1008,
      32'h080C_0408,
      32'h0
  };

  // Medium track length in bits
  localparam int TRACK_BITS = 1 << 22;

  typedef virtual crz_tb_if crz_tb_vif;

  // Clock period of every testbench top, which starts clk at 0
  localparam int CLOCK_PERIOD = 2;

  // Count of rising edges so far, the same from any process at any time. Reading a counter
  // that another process bumps at the same edge would race.
  function automatic longint crz_tb_clock();
    return longint'(($time + CLOCK_PERIOD / 2) / CLOCK_PERIOD);
  endfunction

  // One AXI packet, written or read
  class crz_tb_packet;
    int unsigned words[$];
    longint first_clock;
    longint last_clock;
    longint ready_clocks;

    function new();
      first_clock = -1;
      last_clock  = -1;
      ready_clocks = 0;
    endfunction
  endclass

  // One status transfer
  class crz_tb_status;
    crz_status_t status;
    longint clock;
    longint offered;
  endclass

  // One sector seen on the write port
  class crz_tb_written;
    byte unsigned nrz[$];
    byte unsigned precomp[$];
    byte unsigned pad_nrz;
    byte unsigned pad_precomp;
    longint gate_clock;
    longint first_clock;
    longint last_clock;
  endclass

  // APB4 requester
  class crz_tb_apb;
    crz_tb_vif   bus;
    int unsigned timeout;

    function new(crz_tb_vif vif);
      bus = vif;
      timeout = 1000;
    endfunction

    function void idle();
      bus.psel = 0;
      bus.penable = 0;
      bus.pwrite = 0;
      bus.paddr = '0;
      bus.pwdata = '0;
      bus.pstrb = '0;
      bus.pprot = '0;
    endfunction

    task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                           output bit error);
      int unsigned waited = 0;

      // Setup phase
      @(negedge bus.clk);
      bus.psel = 1;
      bus.penable = 0;
      bus.pwrite = write;
      bus.paddr = addr;
      bus.pwdata = wdata;
      bus.pstrb = 4'hF;
      bus.pprot = '0;

      // Access phase until PREADY
      @(negedge bus.clk);
      bus.penable = 1;
      forever begin
        @(posedge bus.clk);
        if (bus.pready) break;
        waited++;
        if (waited > timeout) begin
          $display("TEST FAILED: APB access to %04h never completed", addr);
          break;
        end
      end
      rdata = bus.prdata;
      error = bus.pslverr;
      @(negedge bus.clk);
      idle();
    endtask

    task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                         output bit error);
      logic [APB_DATA_W-1:0] unused;
      access (1, addr, data, unused, error);
    endtask

    task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                        output bit error);
      access (0, addr, '0, data, error);
    endtask
  endclass

  // Controller side: write data source with random valid gaps
  class crz_tb_wr_source;
    crz_tb_vif bus;
    crz_tb_packet queue[$];
    crz_tb_packet done[$];
    int unsigned gap_percent;
    int unsigned index;
    longint clock;

    function new(crz_tb_vif vif);
      bus = vif;
      gap_percent = 30;
      index = 0;
      clock = 0;
    endfunction

    function void idle();
      bus.s_axis_wr_tvalid = 0;
      bus.s_axis_wr_tdata  = '0;
      bus.s_axis_wr_tlast  = 0;
    endfunction

    function void send(crz_tb_packet packet);
      queue.push_back(packet);
    endfunction

    function bit busy();
      return queue.size() != 0;
    endfunction

    task automatic run();
      bit moved;

      forever begin
        // Take the handshake at the rising edge
        @(posedge bus.clk);
        clock = crz_tb_clock();
        moved = bus.s_axis_wr_tvalid && bus.s_axis_wr_tready;
        if (moved) begin
          if (index == 0) queue[0].first_clock = clock;
          index++;
          if (index == queue[0].words.size()) begin
            queue[0].last_clock = clock;
            done.push_back(queue.pop_front());
            index = 0;
          end
        end

        // Drive the next word, holding an offered one
        @(negedge bus.clk);
        if (bus.s_axis_wr_tvalid && !moved) continue;
        if (queue.size() == 0 || $urandom_range(99) < gap_percent) begin
          idle();
        end else begin
          bus.s_axis_wr_tvalid = 1;
          bus.s_axis_wr_tdata  = queue[0].words[index];
          bus.s_axis_wr_tlast  = index == queue[0].words.size() - 1;
        end
      end
    endtask
  endclass

  // Controller side: read data sink with random backpressure
  class crz_tb_rd_sink;
    crz_tb_vif bus;
    crz_tb_packet packets[$];
    crz_tb_packet current;
    int unsigned stall_percent;
    longint clock;

    function new(crz_tb_vif vif);
      bus = vif;
      stall_percent = 30;
      current = new();
      clock = 0;
    endfunction

    task automatic run();
      forever begin
        @(posedge bus.clk);
        clock = crz_tb_clock();
        if (bus.m_axis_rd_tready && (current.words.size() != 0 || bus.m_axis_rd_tvalid))
          current.ready_clocks++;
        if (bus.m_axis_rd_tvalid && bus.m_axis_rd_tready) begin
          if (current.words.size() == 0) current.first_clock = clock;
          current.words.push_back(bus.m_axis_rd_tdata);
          if (bus.m_axis_rd_tlast) begin
            current.last_clock = clock;
            packets.push_back(current);
            current = new();
          end
        end
        @(negedge bus.clk);
        bus.m_axis_rd_tready = $urandom_range(99) >= stall_percent;
      end
    endtask
  endclass

  // Controller side: status sink with random backpressure
  class crz_tb_status_sink;
    crz_tb_vif bus;
    crz_tb_status statuses[$];
    int unsigned stall_percent;
    longint clock;

    function new(crz_tb_vif vif);
      bus = vif;
      stall_percent = 30;
      clock = 0;
    endfunction

    task automatic run();
      crz_tb_status item;
      longint offered = -1;
      bit reset_taken = 0;
      bit valid;

      forever begin
        @(posedge bus.clk);
        clock = crz_tb_clock();

        // Read tvalid as low until a clock edge has sampled rst_n low. Before that the flop holds
        // its power-up value, which would otherwise count as the offer of the first status.
        valid = bus.m_axis_st_tvalid && reset_taken;
        if (!bus.rst_n) reset_taken = 1;
        if (valid && offered < 0) offered = clock;
        if (valid && bus.m_axis_st_tready) begin
          item = new();
          item.status = crz_status_t'(bus.m_axis_st_tdata);
          item.clock = clock;
          item.offered = offered;
          statuses.push_back(item);
          offered = -1;
        end
        @(negedge bus.clk);
        bus.m_axis_st_tready = $urandom_range(99) >= stall_percent;
      end
    endtask

    // Statuses of one direction, in arrival order
    function void select(bit write, ref crz_tb_status out[$]);
      out.delete();
      foreach (statuses[i]) if (statuses[i].status.write == write) out.push_back(statuses[i]);
    endfunction
  endclass

  // Controller side: read and write gates with the minimum gap
  class crz_tb_gates;
    crz_tb_vif bus;
    longint rd_fall;
    longint wr_fall;

    function new(crz_tb_vif vif);
      bus = vif;
      rd_fall = -1000;
      wr_fall = -1000;
    endfunction

    function void idle();
      bus.rd_gate = 0;
      bus.wr_gate = 0;
    endfunction

    // Raise the gate so the DUT sees it from the returned clock, then hold it high
    task automatic pulse(input bit write, input int unsigned high_clocks, output longint rise);
      longint fall = write ? wr_fall : rd_fall;

      // Keep the gap of at least GATE_GAP_MIN low clocks
      while (crz_tb_clock() + 1 - fall < longint'(GATE_GAP_MIN)) @(posedge bus.clk);
      @(negedge bus.clk);
      if (write) bus.wr_gate = 1;
      else bus.rd_gate = 1;
      rise = crz_tb_clock() + 1;
      repeat (high_clocks) @(negedge bus.clk);
      if (write) bus.wr_gate = 0;
      else bus.rd_gate = 0;
      if (write) wr_fall = crz_tb_clock() + 1;
      else rd_fall = crz_tb_clock() + 1;
    endtask
  endclass

  // AFE and medium: codes in, samples out, and the written bits onto the track
  class crz_tb_afe;
    crz_tb_vif bus;
    int handle;
    int unsigned lanes;
    longint clock;
    longint align_clock;
    real align_position;

    // With exact_scale set, each sample is exact_scale codes per unit of the target on the
    // written NRZ bit at its instant, in place of the channel's readback
    int exact_scale = 0;
    int exact_target[3] = '{1, 2, 1};

    // With exact_first at a track bit, every bit before it is taken at NRZ level exact_level, and
    // that bit and every later one are inverted when exact_invert is set. The first two samples of
    // a sector then carry the interference of the level that the track held up to it.
    longint exact_first = -1;
    bit exact_level = 0;
    bit exact_invert = 0;

    function new(crz_tb_vif vif, int unsigned lane_count, int seed);
      bus = vif;
      lanes = lane_count;
      handle = crz_chan_open(TRACK_BITS, lanes, seed);
      if (handle < 0) $display("TEST FAILED: channel model did not open");
      clock = 0;
      align_clock = -1;
    endfunction

    function void set(string name, real value);
      if (crz_chan_set(handle, name, value) != 0)
        $display("TEST FAILED: channel parameter %s unknown", name);
    endfunction

    // Make the samples of DUT clock at_clock start at track bit position
    function void align(longint at_clock, real position);
      align_clock = at_clock;
      align_position = position;
    endfunction

    // NRZ bit of the exact samples at a track position
    function int exact_bit(int position);
      if (exact_first < 0) return crz_chan_bit(handle, position);
      if (longint'(position) < exact_first) return int'(exact_level);
      return crz_chan_bit(handle, position) ^ int'(exact_invert);
    endfunction

    // Replace the samples of the last clock by the target's response to the written bits
    function void exact_samples(ref byte adc[8]);
      real instant[8];

      crz_chan_instants(handle, instant);
      for (int i = 0; i < int'(lanes); i++) begin
        int k = int'($floor(instant[i]));
        int level = 0;
        for (int j = 0; j < 3; j++)
          level += exact_target[j] * (2 * exact_bit(k - j) - 1);
        adc[i] = byte'(exact_scale * level);
      end
    endfunction

    task automatic run();
      byte adc[8];
      byte unsigned nrz[8];
      byte unsigned precomp[8];

      forever begin
        // Record written bits at the rising edge
        @(posedge bus.clk);
        clock = crz_tb_clock();
        if (bus.wr_enable) begin
          for (int i = 0; i < 8; i++) begin
            nrz[i] = i < lanes ? 8'(bus.wr_nrz[i]) : 8'd0;
            precomp[i] = i < lanes ? 8'(bus.wr_precomp[i]) : 8'd0;
          end
          void'(crz_chan_write(handle, int'(clock * lanes), int'(lanes), nrz, precomp));
        end

        // Drive the samples of the coming clock from this clock's codes
        @(negedge bus.clk);
        if (clock + 1 == align_clock) crz_chan_read_begin(handle, align_position);
        crz_chan_clock(handle, int'(bus.afe_gain_code), int'(bus.afe_phase_code), adc);
        if (exact_scale != 0) exact_samples(adc);
        for (int i = 0; i < MAX_LANES; i++) bus.adc_data[i] = i < lanes ? adc[i][ADC_W-1:0] : '0;
      end
    endtask
  endclass

  // Write port monitor
  class crz_tb_wr_monitor;
    crz_tb_vif bus;
    int unsigned lanes;
    crz_tb_written sectors[$];
    crz_tb_written current;
    longint clock;
    longint gate_rises[$];
    bit gate_seen;
    bit enable_seen;
    bit reset_taken;
    int unsigned pad_errors;

    function new(crz_tb_vif vif, int unsigned lane_count);
      bus = vif;
      lanes = lane_count;
      clock = 0;
      gate_seen = 0;
      enable_seen = 0;
      reset_taken = 0;
      pad_errors = 0;
    endfunction

    task automatic run();
      bit enable;

      forever begin
        @(posedge bus.clk);
        clock = crz_tb_clock();
        if (bus.wr_gate && !gate_seen) gate_rises.push_back(clock);
        gate_seen = bus.wr_gate;

        // Read wr_enable as low until a clock edge has sampled rst_n low. Before that the
        // flops hold their power-up values, and a pulse there would open a sector.
        enable = bus.wr_enable && reset_taken;
        if (!bus.rst_n) reset_taken = 1;

        // Open a sector on the first enabled clock
        if (enable && !enable_seen) begin
          current = new();
          current.first_clock = clock;
          current.gate_clock = gate_rises.size() != 0 ? gate_rises[$] : -1;
        end
        if (enable) begin
          for (int i = 0; i < lanes; i++) begin
            current.nrz.push_back(8'(bus.wr_nrz[i]));
            current.precomp.push_back(8'(bus.wr_precomp[i]));
          end
        end
        if (!enable && enable_seen) begin
          current.last_clock = clock - 1;
          sectors.push_back(current);
        end
        enable_seen = enable;

        // Expect zero bits and codes while the write current is off, once out of reset
        if (bus.rst_n && !bus.wr_enable && (bus.wr_nrz != '0 || bus.wr_precomp != '0)) begin
          if (pad_errors == 0)
            $display("write port: bits or codes with wr_enable low at clock %0d", clock);
          pad_errors++;
        end
      end
    endtask
  endclass

  // Written sector against the write model
  class crz_tb_wr_checker;
    int unsigned lanes;
    byte unsigned precomp_table[8];
    int enable;
    int limit_k;
    int limit_mtr;
    int limit_i;
    int unsigned checked;

    function new(int unsigned lane_count);
      lanes  = lane_count;
      enable = 0;
      foreach (precomp_table[i]) precomp_table[i] = 0;

      // Codewords start with at most 7 zeros and 1 one and end with at most 7 zeros and 2 ones,
      // and a parity group adds 2 free bits between them.
      limit_k   = 16;
      limit_mtr = 5;
      limit_i   = 16;
      checked   = 0;
    endfunction

    // Return the number of problems and print the first of each kind
    function int check(crz_tb_written sector, crz_tb_packet packet, string name);
      int unsigned words[SECTOR_WORDS];
      byte unsigned want_nrz[SECTOR_BITS];
      byte unsigned want_precomp[SECTOR_BITS];
      byte unsigned got_nrz[SECTOR_BITS];
      int problems = 0;
      int clocks = (SECTOR_BITS + lanes - 1) / lanes;
      int k;
      int mtr;
      int i_run;

      checked++;
      if (packet.words.size() != SECTOR_WORDS) begin
        $display("%s: packet has %0d words, cannot model it", name, packet.words.size());
        return 1;
      end
      foreach (words[i]) words[i] = packet.words[i];
      crz_model_write_sector(words, precomp_table, enable, want_nrz, want_precomp);

      // Length of the enabled run
      if (sector.nrz.size() != clocks * lanes) begin
        $display("%s: wr_enable high for %0d clocks, expected %0d (first clock %0d)", name,
                 sector.nrz.size() / lanes, clocks, sector.first_clock);
        problems++;
      end

      // Bits and codes against the model
      for (int j = 0; j < SECTOR_BITS && j < sector.nrz.size(); j++) begin
        if (sector.nrz[j] != want_nrz[j] || sector.precomp[j] != want_precomp[j]) begin
          if (problems < 4)
            $display(
                "%s: bit %0d (clock %0d lane %0d): nrz %0d precomp %0d, expected %0d %0d",
                name,
                j,
                sector.first_clock + j / lanes,
                j % lanes,
                sector.nrz[j],
                sector.precomp[j],
                want_nrz[j],
                want_precomp[j]
            );
          problems++;
        end
      end

      // Run limits of the written data field
      if (sector.nrz.size() >= SECTOR_BITS) begin
        foreach (got_nrz[j]) got_nrz[j] = sector.nrz[j];
        crz_wr_stream_runs(got_nrz, k, mtr, i_run);
        if ((limit_k >= 0 && k > limit_k) || (limit_mtr >= 0 && mtr > limit_mtr) ||
            (limit_i >= 0 && i_run > limit_i)) begin
          $display("%s: data field runs k %0d MTR %0d I %0d exceed %0d %0d %0d", name, k, mtr,
                   i_run, limit_k, limit_mtr, limit_i);
          problems++;
        end
      end
      return problems;
    endfunction
  endclass

  // Everything together
  class crz_tb_env;
    crz_tb_vif bus;
    int unsigned lanes;
    crz_tb_apb apb;
    crz_tb_wr_source wr_source;
    crz_tb_rd_sink rd_sink;
    crz_tb_status_sink status_sink;
    crz_tb_gates gates;
    crz_tb_afe afe;
    crz_tb_wr_monitor wr_monitor;

    function new(crz_tb_vif vif, int unsigned lane_count, int seed);
      bus = vif;
      lanes = lane_count;
      apb = new(bus);
      wr_source = new(bus);
      rd_sink = new(bus);
      status_sink = new(bus);
      gates = new(bus);
      afe = new(bus, lanes, seed);
      wr_monitor = new(bus, lanes);

      // Drive every input to idle
      bus.rst_n = 0;
      bus.adc_data = '0;
      bus.m_axis_rd_tready = 0;
      bus.m_axis_st_tready = 0;
      apb.idle();
      wr_source.idle();
      gates.idle();
    endfunction

    task automatic start();
      fork
        wr_source.run();
        rd_sink.run();
        status_sink.run();
        afe.run();
        wr_monitor.run();
      join_none
    endtask

    task automatic reset(int unsigned clocks);
      @(negedge bus.clk);
      bus.rst_n = 0;
      repeat (clocks) @(negedge bus.clk);
      bus.rst_n = 1;
    endtask

    function longint clock();
      return crz_tb_clock();
    endfunction

    // Load a zone image into the table and make it pending for the next gate
    task automatic load_zone(int unsigned zone, logic [31:0] image[ZONE_WORDS], output bit error);
      logic [31:0] status;
      bit failed;

      error = 0;
      for (int w = 0; w < ZONE_WORDS; w++) begin
        apb.write(REG_ZONE_TABLE + APB_ADDR_W'(zone * 'h100 + 4 * w), image[w], failed);
        error |= failed;
      end
      apb.write(REG_NEXT_ZONE, 32'(zone), failed);
      error |= failed;

      // Wait for the load to finish
      do begin
        apb.read(REG_ZONE_STATUS, status, failed);
        error |= failed;
      end while (status[ZONE_STATUS_LOADING]);
    endtask

    task automatic wait_clocks(int unsigned clocks);
      repeat (clocks) @(posedge bus.clk);
    endtask
  endclass

endpackage
