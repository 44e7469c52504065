// Slot table cover points

module crz_manager_slots_cover (
    input logic clk,
    input logic rst_n,
    input logic chan_rst,
    input logic record_no_data,
    input logic slot_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || chan_rst);

  // Captured sectors that end without data, before and after their slot fills
  c_no_data_record_slot_filling :
  cover property (record_no_data && !slot_full);
  c_no_data_record_slot_full :
  cover property (record_no_data && slot_full);

endmodule

bind crz_manager_slots crz_manager_slots_cover u_slots_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .chan_rst      (chan_rst),
    .record_no_data(fmt.rec_valid && fmt.rec_captured && capture_count != '0 && !fmt.rec_has_data),
    .slot_full     (sector_table.sector_full[capture_slot[0]])
);
