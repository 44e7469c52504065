// Cierzo-RDC, 4-lane build

module crz_rdc4
  import crz_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [     4*ADC_W-1:0] adc_data,
    output logic [ GAIN_CODE_W-1:0] afe_gain_code,
    output logic [PHASE_CODE_W-1:0] afe_phase_code,
    output logic                    afe_ta_flag,
    output logic [           4-1:0] wr_nrz,
    output logic [ 4*PRECOMP_W-1:0] wr_precomp,
    output logic                    wr_enable,
    input  logic                    rd_gate,
    input  logic                    wr_gate,
    input  logic                    s_axis_wr_tvalid,
    output logic                    s_axis_wr_tready,
    input  logic [       AXI_W-1:0] s_axis_wr_tdata,
    input  logic                    s_axis_wr_tlast,
    output logic                    m_axis_rd_tvalid,
    input  logic                    m_axis_rd_tready,
    output logic [       AXI_W-1:0] m_axis_rd_tdata,
    output logic                    m_axis_rd_tlast,
    output logic                    m_axis_st_tvalid,
    input  logic                    m_axis_st_tready,
    output logic [    STATUS_W-1:0] m_axis_st_tdata,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,
    output logic                    irq
);

  crz_core #(
      .LANES(4)
  ) u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_data        (adc_data),
      .afe_gain_code   (afe_gain_code),
      .afe_phase_code  (afe_phase_code),
      .afe_ta_flag     (afe_ta_flag),
      .wr_nrz          (wr_nrz),
      .wr_precomp      (wr_precomp),
      .wr_enable       (wr_enable),
      .rd_gate         (rd_gate),
      .wr_gate         (wr_gate),
      .s_axis_wr_tvalid(s_axis_wr_tvalid),
      .s_axis_wr_tready(s_axis_wr_tready),
      .s_axis_wr_tdata (s_axis_wr_tdata),
      .s_axis_wr_tlast (s_axis_wr_tlast),
      .m_axis_rd_tvalid(m_axis_rd_tvalid),
      .m_axis_rd_tready(m_axis_rd_tready),
      .m_axis_rd_tdata (m_axis_rd_tdata),
      .m_axis_rd_tlast (m_axis_rd_tlast),
      .m_axis_st_tvalid(m_axis_st_tvalid),
      .m_axis_st_tready(m_axis_st_tready),
      .m_axis_st_tdata (m_axis_st_tdata),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq)
  );

endmodule
