// Decoding jobs between the sector manager and the LDPC decoder

interface crz_dec_job_if (
    input logic clk
);
  import crz_pkg::*;

  logic                          req_valid;
  logic                          req_ready;
  crz_dec_job_t                  req;
  logic                          stop;
  // One stop line per LLR slot, for the job that owns that slot
  logic          [LLR_SLOTS-1:0] stop_slots;
  logic                          done_valid;
  crz_dec_done_t                 done;

  modport mgr(
      output req_valid,
      output req,
      output stop,
      output stop_slots,
      input req_ready,
      input done_valid,
      input done
  );
  modport dec(
      input req_valid,
      input req,
      input stop,
      input stop_slots,
      output req_ready,
      output done_valid,
      output done
  );
  modport mon(
      input req_valid,
      input req,
      input stop,
      input stop_slots,
      input req_ready,
      input done_valid,
      input done
  );
endinterface
