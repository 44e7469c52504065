// Zone table, parameter banks and bank hand-over

module crz_control_zones
  import crz_pkg::*;
#(
    parameter int unsigned USERS_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,

    // Zone-table port from the APB side
    input  logic                  table_read,
    input  logic                  table_write,
    input  logic [  ZONE_W+6-1:0] table_addr,
    input  logic [APB_DATA_W-1:0] table_wdata,
    output logic [APB_DATA_W-1:0] table_rdata,

    // Load request
    input logic              next_zone_write,
    input logic [ZONE_W-1:0] next_zone,

    // Gate hand-over
    input  logic               take,
    input  logic               release_fmt,
    input  logic               release_fmt_bank,
    input  logic               release_wr,
    input  logic               release_wr_bank,
    output logic               active_bank,
    output logic [ ZONE_W-1:0] active_zone,
    output logic               pending_valid,
    output logic [ ZONE_W-1:0] pending_zone,
    output logic               pending_loading,
    output logic [USERS_W-1:0] bank_users      [2],
    output logic               load_done,

    output crz_zone_t bank[2]
);

  localparam int unsigned WORD_W = 6;
  localparam int unsigned TABLE_WORDS = NUM_ZONES * (1 << WORD_W);
  localparam int unsigned WORDS_USED = 30;
  localparam logic [USERS_W-1:0] USERS_MAX = '1;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_WAIT,
    LOAD_READ
  } load_state_e;

  load_state_e                           load_state;
  logic        [             ZONE_W-1:0] load_zone;
  logic        [             WORD_W-1:0] issue_word;
  logic                                  issue;
  logic                                  read_valid;
  logic        [             WORD_W-1:0] read_word;
  logic                                  data_valid;
  logic        [             WORD_W-1:0] data_word;
  logic        [         APB_DATA_W-1:0] data;
  logic                                  restart;
  logic                                  last_written;
  logic                                  ram_en;
  logic                                  ram_we;
  logic        [$clog2(TABLE_WORDS)-1:0] ram_addr;
  logic        [         APB_DATA_W-1:0] ram_wdata;
  logic        [         APB_DATA_W-1:0] ram_rdata;
  logic                                  take_bank;
  logic                                  target_bank;
  logic                                  bank_write;

  // Share the table RAM, APB first
  assign issue = (load_state == LOAD_READ) && !table_read && !table_write
      && (issue_word < WORD_W'(WORDS_USED)) && !restart && !next_zone_write;

  always_comb begin
    ram_en    = table_read || table_write || issue;
    ram_we    = table_write;
    ram_addr  = (table_read || table_write) ? table_addr : {load_zone, issue_word};
    ram_wdata = table_wdata;
  end

  crz_ram_sp #(
      .WORDS(TABLE_WORDS),
      .WIDTH(APB_DATA_W)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign table_rdata = ram_rdata;

  // Restart a load when its zone is written
  assign restart = table_write && (table_addr[ZONE_W+WORD_W-1:WORD_W] == load_zone)
      && (load_state == LOAD_READ);

  assign target_bank = ~active_bank;
  assign last_written = data_valid && (data_word == WORD_W'(WORDS_USED - 1));

  // Sequence the background load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state <= LOAD_IDLE;
      load_zone  <= '0;
      issue_word <= '0;
      read_valid <= 1'b0;
      read_word  <= '0;
      data_valid <= 1'b0;
      data_word  <= '0;
      load_done  <= 1'b0;
    end else begin
      load_done  <= 1'b0;
      read_valid <= issue;
      read_word  <= issue_word;
      data_valid <= read_valid;
      data_word  <= read_word;
      if (issue) issue_word <= issue_word + 1'b1;

      if (next_zone_write) begin
        load_state <= LOAD_WAIT;
        load_zone  <= next_zone;
        read_valid <= 1'b0;
        data_valid <= 1'b0;
      end else if (restart) begin
        issue_word <= '0;
        read_valid <= 1'b0;
        data_valid <= 1'b0;
      end else if (load_state == LOAD_WAIT && bank_users[target_bank] == '0) begin
        load_state <= LOAD_READ;
        issue_word <= '0;
      end else if (load_state == LOAD_READ && last_written) begin
        load_state <= LOAD_IDLE;
        load_done  <= 1'b1;
      end
    end
  end

  // Capture the RAM word one stage before the bank
  always_ff @(posedge clk) begin
    if (read_valid) data <= ram_rdata;
  end

  assign pending_loading = (load_state != LOAD_IDLE);

  // Hand the pending bank to a starting sector
  assign take_bank = pending_valid ? ~active_bank : active_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank   <= 1'b0;
      active_zone   <= '0;
      pending_valid <= 1'b0;
      pending_zone  <= '0;
    end else begin
      if (take && pending_valid) begin
        active_bank   <= ~active_bank;
        active_zone   <= pending_zone;
        pending_valid <= 1'b0;
      end

      if (next_zone_write) begin
        pending_valid <= 1'b0;
        pending_zone  <= next_zone;
      end else if (load_state == LOAD_READ && last_written && !restart) begin
        pending_valid <= 1'b1;
        pending_zone  <= load_zone;
      end
    end
  end

  // Count the live sectors on each bank
  for (genvar b = 0; b < 2; b++) begin : g_users
    logic up;
    logic down_fmt;
    logic down_wr;

    assign up       = take && (take_bank == 1'(b));
    assign down_fmt = release_fmt && (release_fmt_bank == 1'(b));
    assign down_wr  = release_wr && (release_wr_bank == 1'(b));

    // Soft reset empties the live units without releases, so it clears the count
    always_ff @(posedge clk) begin
      if (!rst_n || chan_rst) begin
        bank_users[b] <= '0;
      end else begin
        case ({
          up, down_fmt, down_wr
        })
          3'b100: if (bank_users[b] != USERS_MAX) bank_users[b] <= bank_users[b] + 1'b1;
          3'b010, 3'b001, 3'b111: if (bank_users[b] != '0) bank_users[b] <= bank_users[b] - 1'b1;
          3'b011:
          if (bank_users[b] > USERS_W'(1)) bank_users[b] <= bank_users[b] - USERS_W'(2);
          else bank_users[b] <= '0;
          default: ;
        endcase
      end
    end
  end

  // Unpack loaded words into the bank
  assign bank_write = data_valid && (load_state == LOAD_READ);

  crz_control_unpack u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .write(bank_write),
      .bank_select(target_bank),
      .word(data_word),
      .data(data),
      .bank(bank)
  );

endmodule
