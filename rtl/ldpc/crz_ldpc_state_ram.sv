// Check-state RAM in slices

module crz_ldpc_state_ram
  import crz_pkg::*;
  import crz_ldpc_code_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned WIDTH = LDPC_Z * CHK_STATE_W,
    parameter int unsigned SLICE_WIDTH = STATE_SLICE_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               read_next,
    input  logic [LAYER_W-1:0] read_layer_next,
    output logic [  WIDTH-1:0] rdata,
    input  logic               write_next,
    input  logic [LAYER_W-1:0] write_layer_next,
    input  logic [  WIDTH-1:0] wdata
);

  // The last slice takes the remainder of the width
  localparam int unsigned SLICES = slice_count(WIDTH, SLICE_WIDTH);
  localparam int unsigned LAST_WIDTH = WIDTH - (SLICES - 1) * SLICE_WIDTH;

  logic [SLICES-1:0] read_copy;
  logic [SLICES-1:0][LAYER_W-1:0] read_layer_copy;
  logic [SLICES-1:0] write_copy;
  logic [SLICES-1:0][LAYER_W-1:0] write_layer_copy;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned LOW = s * SLICE_WIDTH;
    localparam int unsigned BITS = (s == SLICES - 1) ? LAST_WIDTH : SLICE_WIDTH;

    // Register one copy of the controls for each slice
    // Each copy drives only the macros of its own slice, because one net into every macro of the
    // RAM is far too slow before placement. The keep attribute stops synthesis from merging the
    // copies back into one register.
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_copy[s]  <= 1'b0;
        write_copy[s] <= 1'b0;
      end else begin
        read_copy[s]  <= read_next;
        write_copy[s] <= write_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      read_layer_copy[s]  <= read_layer_next;
      write_layer_copy[s] <= write_layer_next;
    end

    crz_ram_1r1w #(
        .WORDS       (LDPC_LAYERS),
        .WIDTH       (BITS),
        .ALWAYS_MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .re   (read_copy[s]),
        .raddr(read_layer_copy[s]),
        .rdata(rdata[LOW+:BITS]),
        .we   (write_copy[s]),
        .waddr(write_layer_copy[s]),
        .wdata(wdata[LOW+:BITS])
    );
  end

endmodule
