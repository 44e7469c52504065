// Decoding jobs between the sector manager and the LDPC decoder

interface crz_dec_job_if (
    input logic clk
);
  import crz_pkg::*;

  logic          req_valid;
  logic          req_ready;
  crz_dec_job_t  req;
  logic          stop;
  logic          done_valid;
  crz_dec_done_t done;

  modport mgr(
      output req_valid, output req, output stop, input req_ready, input done_valid, input done
  );
  modport dec(
      input req_valid, input req, input stop, output req_ready, output done_valid, output done
  );
  modport mon(
      input req_valid, input req, input stop, input req_ready, input done_valid, input done
  );
endinterface
