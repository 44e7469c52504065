// APB driver and helpers for the control-block testbenches

package crz_control_tb_pkg;

  // Random stream of one testbench process. The simulator's own random calls share one stream
  // among all processes, and a coverage build can wake the processes in another order than a
  // plain one. A process that draws from its own stream sees the same values in both builds.
  class crz_tb_stream;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h6A09_E667_F3BC_C909;
      if (state == 0) state = 1;
    endfunction

    // Draw 32 bits (xorshift64*)
    function automatic int unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    // Draw from 0 to high
    function automatic int unsigned range(int unsigned high);
      return next() % (high + 1);
    endfunction
  endclass

  class crz_apb_driver;
    virtual crz_apb_if vif;
    crz_tb_stream draws;
    int unsigned transfers;
    int unsigned max_wait;

    function new(virtual crz_apb_if vif);
      this.vif  = vif;
      transfers = 0;
      max_wait  = 0;
    endfunction

    // Drive the bus idle on the next falling edge
    task automatic idle(int unsigned clocks = 1);
      repeat (clocks) begin
        @(negedge vif.clk);
        vif.psel = 0;
        vif.penable = 0;
      end
    endtask

    function automatic void init();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '1;
      vif.pprot = '0;
    endfunction

    // Run one transfer and leave the bus in its access phase with pready high
    task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error, input bit now = 0);
      int unsigned waits;
      if (!now) @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      if (draws != null) begin
        vif.pstrb = 4'(draws.next());
        vif.pprot = 3'(draws.next());
      end else begin
        vif.pstrb = 4'($urandom);
        vif.pprot = 3'($urandom);
      end
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      while (vif.pready !== 1'b1) begin
        @(negedge vif.clk);
        waits++;
        if (waits > 100) begin
          $display("TEST FAILED: APB access at %h never completed", addr);
          $finish;
        end
      end
      if (waits > max_wait) max_wait = waits;
      rdata = vif.prdata;
      error = vif.pslverr;
      transfers++;
    endtask

    task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit error,
                         input bit chain = 0, input bit now = 0);
      logic [31:0] unused;
      transfer(1, addr, data, unused, error, now);
      if (!chain) idle();
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit error,
                        input bit chain = 0, input bit now = 0);
      transfer(0, addr, '0, data, error, now);
      if (!chain) idle();
    endtask
  endclass

endpackage
