// Running syndrome of the hard decisions

module crz_ldpc_syndrome
  import crz_pkg::*;
  import crz_ldpc_pkg::*;
#(
    parameter int unsigned Z = LDPC_Z
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            update,
    input  logic [LAYER_W-1:0]              row,
    input  logic                            first,
    input  logic [      Z-1:0]              hd,
    input  logic [        1:0]              other_valid,
    input  logic [        1:0][LAYER_W-1:0] other_row,
    input  logic [        1:0][      Z-1:0] other_flip,
    output logic                            all_zero,
    output logic                            all_known
);

  logic [LDPC_ROWS-1:0][Z-1:0] syndrome;
  logic [LDPC_ROWS-1:0]        known;

  // Restart a row at its own layer, then follow flips from other layers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      syndrome <= '0;
      known <= '0;
    end else if (update) begin
      for (int r = 0; r < LDPC_ROWS; r++) begin
        logic [Z-1:0] next_row;
        next_row = syndrome[r];
        if (row == LAYER_W'(r)) begin
          next_row = first ? hd : next_row ^ hd;
        end
        for (int o = 0; o < 2; o++) begin
          if (other_valid[o] && other_row[o] == LAYER_W'(r)) next_row = next_row ^ other_flip[o];
        end
        syndrome[r] <= next_row;
      end
      if (first) known[row] <= 1'b1;
    end
  end

  assign all_zero  = !(|syndrome);
  assign all_known = &known;

endmodule
