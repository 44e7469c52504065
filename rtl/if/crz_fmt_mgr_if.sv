// Slot requests and sector records from the format unit to the sector manager

interface crz_fmt_mgr_if (
    input logic clk
);
  import crz_pkg::*;

  logic                                alloc_req;
  logic                                alloc_ack;
  logic                                alloc_ok;
  logic             [             1:0] alloc_llr_slot;
  logic                                rec_valid;
  logic             [       SEQ_W-1:0] rec_seq;
  logic             [      ZONE_W-1:0] rec_zone;
  crz_result_e                         rec_result;
  logic                                rec_captured;
  logic                                rec_has_data;
  logic             [            13:0] rec_erased_bits;
  logic             [             4:0] rec_range_count;
  crz_erase_range_t [ERASE_RANGES-1:0] rec_ranges;

  modport fmt(
      output alloc_req,
      input alloc_ack,
      input alloc_ok,
      input alloc_llr_slot,
      output rec_valid,
      output rec_seq,
      output rec_zone,
      output rec_result,
      output rec_captured,
      output rec_has_data,
      output rec_erased_bits,
      output rec_range_count,
      output rec_ranges
  );
  modport mgr(
      input alloc_req,
      output alloc_ack,
      output alloc_ok,
      output alloc_llr_slot,
      input rec_valid,
      input rec_seq,
      input rec_zone,
      input rec_result,
      input rec_captured,
      input rec_has_data,
      input rec_erased_bits,
      input rec_range_count,
      input rec_ranges
  );
  modport mon(
      input alloc_req,
      input alloc_ack,
      input alloc_ok,
      input alloc_llr_slot,
      input rec_valid,
      input rec_seq,
      input rec_zone,
      input rec_result,
      input rec_captured,
      input rec_has_data,
      input rec_erased_bits,
      input rec_range_count,
      input rec_ranges
  );
endinterface
