// Bank hand-over checks

module crz_control_zones_checker
  import crz_pkg::*;
#(
    parameter int unsigned USERS_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic take,
    input logic release_fmt,
    input logic release_fmt_bank,
    input logic release_wr,
    input logic release_wr_bank,
    input logic active_bank,
    input logic pending_valid,
    input logic pending_loading,
    input logic [USERS_W-1:0] bank_users[2],
    input logic bank_write,
    input logic bank_select,
    input crz_zone_t bank[2]
);

  logic [1:0] releases[2];
  logic take_bank;

  assign take_bank = pending_valid ? ~active_bank : active_bank;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    crz_zone_t params;
    crz_zone_t previous;
    logic      was_used;
    logic      changed;

    assign params = bank[b];

    // Compare in a flop, because Verilator samples the wide struct wrongly in a property
    always_ff @(posedge clk) begin
      previous <= params;
      was_used <= rst_n && bank_users[b] != '0;
      changed  <= was_used && (params != previous);
    end

    assign releases[b] = 2'(release_fmt && release_fmt_bank == 1'(b))
        + 2'(release_wr && release_wr_bank == 1'(b));

    property no_release_without_user;
      @(posedge clk) disable iff (!rst_n || chan_rst)
      (USERS_W + 1)'(releases[b])
          <= (USERS_W + 1)'(bank_users[b]) + (USERS_W + 1)'(take && take_bank == 1'(b));
    endproperty

    property users_below_limit;
      @(posedge clk) disable iff (!rst_n) bank_users[b] != '1;
    endproperty

    property used_bank_frozen;
      @(posedge clk) disable iff (!rst_n) !changed;
    endproperty

    assert property (no_release_without_user)
    else $error("crz_control: release of bank %0d with no sector on it", b);
    assert property (users_below_limit)
    else $error("crz_control: bank %0d use count saturated", b);
    assert property (used_bank_frozen)
    else $error("crz_control: bank %0d changed while a sector used it", b);
  end

  property no_take_while_loading;
    @(posedge clk) disable iff (!rst_n) take |-> !pending_loading;
  endproperty

  property pending_is_complete;
    @(posedge clk) disable iff (!rst_n) pending_valid |-> !pending_loading;
  endproperty

  property load_into_idle_bank;
    @(posedge clk) disable iff (!rst_n)
    bank_write |-> bank_select != active_bank && bank_users[bank_select] == '0;
  endproperty

  property take_switches_bank;
    @(posedge clk) disable iff (!rst_n) take && pending_valid |=> active_bank != $past(
        active_bank
    );
  endproperty

  property active_bank_held_while_loading;
    @(posedge clk) disable iff (!rst_n) pending_loading |=> $stable(
        active_bank
    );
  endproperty

  assert property (no_take_while_loading)
  else $error("crz_control: bank taken while a load is incomplete");
  assert property (pending_is_complete)
  else $error("crz_control: pending bank marked valid during a load");
  assert property (load_into_idle_bank)
  else $error("crz_control: load wrote the active bank or a bank in use");
  assert property (take_switches_bank)
  else $error("crz_control: take did not switch to the pending bank");
  assert property (active_bank_held_while_loading)
  else $error("crz_control: active bank changed during a load");

endmodule

`ifndef SYNTHESIS
bind crz_control_zones crz_control_zones_checker #(
    .USERS_W(USERS_W)
) zones_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .chan_rst        (chan_rst),
    .take            (take),
    .release_fmt     (release_fmt),
    .release_fmt_bank(release_fmt_bank),
    .release_wr      (release_wr),
    .release_wr_bank (release_wr_bank),
    .active_bank     (active_bank),
    .pending_valid   (pending_valid),
    .pending_loading (pending_loading),
    .bank_users      (bank_users),
    .bank_write      (bank_write),
    .bank_select     (target_bank),
    .bank            (bank)
);
`endif
