// Read output with flat ports for block layout

module crz_read_output_syn
  import crz_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                chan_rst,
    input  logic                                hd_valid,
    input  logic                                hd_slot,
    input  logic        [LDPC_COL_W-1:0]        hd_col,
    input  logic        [    LDPC_Z-1:0][0:0]   hd_data,
    input  logic                                desc_valid,
    output logic                                desc_ready,
    input  crz_desc_t                           desc_desc,
    output logic                                desc_free_valid,
    output logic                                desc_free_slot,
    output logic                                rd_tvalid,
    input  logic                                rd_tready,
    output logic        [     AXI_W-1:0]        rd_tdata,
    output logic                                rd_tlast,
    output logic                                status_valid,
    input  logic                                status_ready,
    output crz_status_t                         status_status
);

  crz_cfg_if cfg (.clk(clk));
  crz_col_wr_if #(.W(1)) hd (.clk(clk));
  crz_desc_if desc (.clk(clk));
  crz_axis_if #(.W(AXI_W)) rd (.clk(clk));
  crz_status_if status (.clk(clk));

  // Tie off the zone banks and controls, which the read output does not read
  assign cfg.bank[0]  = '0;
  assign cfg.bank[1]  = '0;
  assign cfg.glb      = '0;
  assign cfg.chan_rst = chan_rst;

  assign hd.valid     = hd_valid;
  assign hd.slot      = hd_slot;
  assign hd.col       = hd_col;
  assign hd.data      = hd_data;
  assign desc.valid   = desc_valid;
  assign desc.desc    = desc_desc;
  assign rd.tready    = rd_tready;
  assign status.ready = status_ready;

  crz_read_output u_read_output (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .hd    (hd),
      .desc  (desc),
      .rd    (rd),
      .status(status)
  );

  assign desc_ready      = desc.ready;
  assign desc_free_valid = desc.free_valid;
  assign desc_free_slot  = desc.free_slot;
  assign rd_tvalid       = rd.tvalid;
  assign rd_tdata        = rd.tdata;
  assign rd_tlast        = rd.tlast;
  assign status_valid    = status.valid;
  assign status_status   = status.status;

endmodule
