// Top-level port bundle for the testbench

interface crz_tb_if (
    input logic clk
);
  import crz_pkg::*;

  logic                                   rst_n;
  logic [   MAX_LANES-1:0][    ADC_W-1:0] adc_data;
  logic [ GAIN_CODE_W-1:0]                afe_gain_code;
  logic [PHASE_CODE_W-1:0]                afe_phase_code;
  logic                                   afe_ta_flag;
  logic [   MAX_LANES-1:0]                wr_nrz;
  logic [   MAX_LANES-1:0][PRECOMP_W-1:0] wr_precomp;
  logic                                   wr_enable;
  logic                                   rd_gate;
  logic                                   wr_gate;
  logic                                   s_axis_wr_tvalid;
  logic                                   s_axis_wr_tready;
  logic [       AXI_W-1:0]                s_axis_wr_tdata;
  logic                                   s_axis_wr_tlast;
  logic                                   m_axis_rd_tvalid;
  logic                                   m_axis_rd_tready;
  logic [       AXI_W-1:0]                m_axis_rd_tdata;
  logic                                   m_axis_rd_tlast;
  logic                                   m_axis_st_tvalid;
  logic                                   m_axis_st_tready;
  logic [    STATUS_W-1:0]                m_axis_st_tdata;
  logic [  APB_ADDR_W-1:0]                paddr;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic [  APB_DATA_W-1:0]                pwdata;
  logic [             3:0]                pstrb;
  logic [             2:0]                pprot;
  logic                                   pready;
  logic [  APB_DATA_W-1:0]                prdata;
  logic                                   pslverr;
  logic                                   irq;
endinterface
