// APB driver and helpers for the control-block testbenches

package crz_control_tb_pkg;

  class crz_apb_driver;
    virtual crz_apb_if vif;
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
      vif.pstrb = 4'($urandom);
      vif.pprot = 3'($urandom);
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
