// Format frame delay line with flat ports for block layout

module crz_format_frame_syn
  import crz_pkg::*;
#(
    parameter  int unsigned LANES       = 8,
    // Ring depth and entry width as the format unit sets them
    localparam int unsigned FRAME_DELAY = (288 + LANES - 1) / LANES + 12,
    localparam int unsigned DEPTH       = FRAME_DELAY - 4,
    localparam int unsigned ENTRY_W     = $clog2(16)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear,
    input  logic                                        in_valid,
    input  logic     [          LANES-1:0][ EQ_W-1:0]   in_y,
    input  logic     [          LANES-1:0]              in_erase,
    input  logic                                        push,
    input  logic     [$clog2(DEPTH+1)-1:0]              push_wait,
    input  logic     [  $clog2(LANES)-1:0]              push_shift,
    input  logic     [          POS_W-1:0]              push_count,
    input  logic     [                1:0]              push_slot,
    input  crz_ctx_t                                    push_ctx,
    input  logic     [        ENTRY_W-1:0]              push_entry,
    input  logic                                        shorten,
    input  logic     [          POS_W-1:0]              shorten_count,
    output logic                                        frame_valid,
    input  logic                                        frame_ready,
    output logic                                        frame_first,
    output logic                                        frame_last,
    output logic     [          LANES-1:0][ EQ_W-1:0]   frame_y,
    output logic     [          LANES-1:0]              frame_erase,
    output logic     [          LANES-1:0][LLR_W-1:0]   frame_apriori,
    output logic     [                1:0]              frame_llr_slot,
    output crz_ctx_t                                    frame_ctx,
    output logic     [          POS_W-1:0]              out_fbase,
    output logic                                        out_full,
    output logic     [        ENTRY_W-1:0]              out_entry
);

  crz_frame_if #(.LANES(LANES)) frame (.clk(clk));

  assign frame.ready = frame_ready;

  crz_format_frame #(
      .LANES  (LANES),
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .in_valid     (in_valid),
      .in_y         (in_y),
      .in_erase     (in_erase),
      .push         (push),
      .push_wait    (push_wait),
      .push_shift   (push_shift),
      .push_count   (push_count),
      .push_slot    (push_slot),
      .push_ctx     (push_ctx),
      .push_entry   (push_entry),
      .shorten      (shorten),
      .shorten_count(shorten_count),
      .frame        (frame),
      .out_fbase    (out_fbase),
      .out_full     (out_full),
      .out_entry    (out_entry)
  );

  assign frame_valid    = frame.valid;
  assign frame_first    = frame.first;
  assign frame_last     = frame.last;
  assign frame_y        = frame.y;
  assign frame_erase    = frame.erase;
  assign frame_apriori  = frame.apriori;
  assign frame_llr_slot = frame.llr_slot;
  assign frame_ctx      = frame.ctx;

endmodule
