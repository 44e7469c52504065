// Front end cover points

module crz_frontend_cover (
    input logic clk,
    input logic rst_n,
    input logic ta_event,
    input logic dropout_event,
    input logic erased,
    input logic dc_frozen,
    input logic restart
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Defect flags
  c_asperity :
  cover property (ta_event);
  c_dropout :
  cover property (dropout_event);
  c_erased_samples :
  cover property (erased);

  // Offset loop held
  c_dc_frozen :
  cover property (dc_frozen);

  // Offset loop across a restart clock
  c_offset_restart :
  cover property (restart);

endmodule

bind crz_frontend crz_frontend_cover u_frontend_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ta_event     (events.ta_event),
    .dropout_event(events.dropout_event),
    .erased       (fe.valid && (|fe.erase)),
    .dc_frozen    (dec.valid && (cfg.glb.dc_freeze || dec.tag.retry == crz_pkg::RETRY_FROZEN)),
    .restart      (dec.valid && dec.restart && !cfg.glb.dc_freeze
                   && dec.tag.retry != crz_pkg::RETRY_FROZEN)
);
