// Bank ownership proof of the zone hand-over

module crz_control_banks_formal
  import crz_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              chan_rst,
    input logic              table_read,
    input logic              table_write,
    input logic [       9:0] table_addr,
    input logic [      31:0] table_wdata,
    input logic              next_zone_write,
    input logic [ZONE_W-1:0] next_zone,
    input logic              take,
    input logic              release_fmt,
    input logic              release_fmt_bank,
    input logic              release_wr,
    input logic              release_wr_bank
);

  logic                   active_bank;
  logic      [ZONE_W-1:0] active_zone;
  logic                   pending_valid;
  logic      [ZONE_W-1:0] pending_zone;
  logic                   pending_loading;
  logic      [       4:0] bank_users         [2];
  logic                   load_done;
  logic      [      31:0] table_rdata;
  crz_zone_t              bank               [2];
  logic                   initialized = 1'b0;
  logic                   take_bank;
  logic      [       1:0] releases           [2];

  crz_control_zones u_zones (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_rst        (chan_rst),
      .table_read      (table_read),
      .table_write     (table_write),
      .table_addr      (table_addr),
      .table_wdata     (table_wdata),
      .table_rdata     (table_rdata),
      .next_zone_write (next_zone_write),
      .next_zone       (next_zone),
      .take            (take),
      .release_fmt     (release_fmt),
      .release_fmt_bank(release_fmt_bank),
      .release_wr      (release_wr),
      .release_wr_bank (release_wr_bank),
      .active_bank     (active_bank),
      .active_zone     (active_zone),
      .pending_valid   (pending_valid),
      .pending_zone    (pending_zone),
      .pending_loading (pending_loading),
      .bank_users      (bank_users),
      .load_done       (load_done),
      .bank            (bank)
  );

  // Start from reset
  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // Follow the gate and release rules of the neighbours
  assign take_bank = pending_valid ? ~active_bank : active_bank;

  for (genvar b = 0; b < 2; b++) begin : g_release
    assign releases[b] = 2'(release_fmt && release_fmt_bank == 1'(b))
        + 2'(release_wr && release_wr_bank == 1'(b));

    always_comb begin
      if (rst_n && !chan_rst)
        assume (6'(releases[b]) <= 6'(bank_users[b]) + 6'(take && take_bank == 1'(b)));
      if (rst_n) assume (bank_users[b] != 5'd31 || !take);
    end
  end

  always_comb begin
    assume (!(take && (pending_loading || chan_rst)));
    assume (!(table_read && table_write));
  end

  // Reach a complete load and a bank switch
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      cover (load_done);
      cover (take && pending_valid);
    end
  end

  // A load writes only an idle bank, and a pending bank is complete
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (!u_zones.bank_write || (u_zones.target_bank != active_bank
                                      && bank_users[u_zones.target_bank] == '0));
      assert (!pending_valid || !pending_loading);
    end
  end

endmodule
