// Top-level wrapper for either build

module crz_tb_dut #(
    parameter int unsigned LANES = 8
) (
    crz_tb_if bus
);
  import crz_pkg::*;

  logic [LANES*ADC_W-1:0] adc_lanes;
  logic [LANES-1:0] nrz_lanes;
  logic [LANES*PRECOMP_W-1:0] precomp_lanes;

  // Pass the low lanes and zero the rest
  assign adc_lanes = bus.adc_data[LANES-1:0];
  assign bus.wr_nrz = MAX_LANES'(nrz_lanes);
  assign bus.wr_precomp = (MAX_LANES * PRECOMP_W)'(precomp_lanes);

  if (LANES == 8) begin : g_large
    crz_rdc8 dut (
        .clk             (bus.clk),
        .rst_n           (bus.rst_n),
        .adc_data        (adc_lanes),
        .afe_gain_code   (bus.afe_gain_code),
        .afe_phase_code  (bus.afe_phase_code),
        .afe_ta_flag     (bus.afe_ta_flag),
        .wr_nrz          (nrz_lanes),
        .wr_precomp      (precomp_lanes),
        .wr_enable       (bus.wr_enable),
        .rd_gate         (bus.rd_gate),
        .wr_gate         (bus.wr_gate),
        .s_axis_wr_tvalid(bus.s_axis_wr_tvalid),
        .s_axis_wr_tready(bus.s_axis_wr_tready),
        .s_axis_wr_tdata (bus.s_axis_wr_tdata),
        .s_axis_wr_tlast (bus.s_axis_wr_tlast),
        .m_axis_rd_tvalid(bus.m_axis_rd_tvalid),
        .m_axis_rd_tready(bus.m_axis_rd_tready),
        .m_axis_rd_tdata (bus.m_axis_rd_tdata),
        .m_axis_rd_tlast (bus.m_axis_rd_tlast),
        .m_axis_st_tvalid(bus.m_axis_st_tvalid),
        .m_axis_st_tready(bus.m_axis_st_tready),
        .m_axis_st_tdata (bus.m_axis_st_tdata),
        .paddr           (bus.paddr),
        .psel            (bus.psel),
        .penable         (bus.penable),
        .pwrite          (bus.pwrite),
        .pwdata          (bus.pwdata),
        .pstrb           (bus.pstrb),
        .pprot           (bus.pprot),
        .pready          (bus.pready),
        .prdata          (bus.prdata),
        .pslverr         (bus.pslverr),
        .irq             (bus.irq)
    );
  end else begin : g_small
    crz_rdc4 dut (
        .clk             (bus.clk),
        .rst_n           (bus.rst_n),
        .adc_data        (adc_lanes),
        .afe_gain_code   (bus.afe_gain_code),
        .afe_phase_code  (bus.afe_phase_code),
        .afe_ta_flag     (bus.afe_ta_flag),
        .wr_nrz          (nrz_lanes),
        .wr_precomp      (precomp_lanes),
        .wr_enable       (bus.wr_enable),
        .rd_gate         (bus.rd_gate),
        .wr_gate         (bus.wr_gate),
        .s_axis_wr_tvalid(bus.s_axis_wr_tvalid),
        .s_axis_wr_tready(bus.s_axis_wr_tready),
        .s_axis_wr_tdata (bus.s_axis_wr_tdata),
        .s_axis_wr_tlast (bus.s_axis_wr_tlast),
        .m_axis_rd_tvalid(bus.m_axis_rd_tvalid),
        .m_axis_rd_tready(bus.m_axis_rd_tready),
        .m_axis_rd_tdata (bus.m_axis_rd_tdata),
        .m_axis_rd_tlast (bus.m_axis_rd_tlast),
        .m_axis_st_tvalid(bus.m_axis_st_tvalid),
        .m_axis_st_tready(bus.m_axis_st_tready),
        .m_axis_st_tdata (bus.m_axis_st_tdata),
        .paddr           (bus.paddr),
        .psel            (bus.psel),
        .penable         (bus.penable),
        .pwrite          (bus.pwrite),
        .pwdata          (bus.pwdata),
        .pstrb           (bus.pstrb),
        .pprot           (bus.pprot),
        .pready          (bus.pready),
        .prdata          (bus.prdata),
        .pslverr         (bus.pslverr),
        .irq             (bus.irq)
    );
  end
endmodule
