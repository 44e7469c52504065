// Written data field run-length monitor

module crz_write_field_monitor
  import crz_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [LANES-1:0] wr_nrz,
    input logic             wr_enable
);

  localparam int unsigned LIMIT_MTR = 5;
  localparam int unsigned LIMIT_K = 16;
  localparam int unsigned LIMIT_I = 16;
  localparam int unsigned DATA_END = DATA_OFFSET + DATA_BITS;

  int sectors = 0;
  int position;
  int ones;
  int zeros;
  int interleave_zeros[2];
  int worst_mtr;
  int worst_k;
  int worst_i;
  bit nrz_prev;
  bit active = 0;

  // Recover code bits and follow the runs inside the data field
  always @(posedge clk) begin
    if (!rst_n) begin
      active = 0;
    end else if (wr_enable) begin
      if (!active) begin
        active = 1;
        position = 0;
        nrz_prev = 0;
        ones = 0;
        zeros = 0;
        interleave_zeros[0] = 0;
        interleave_zeros[1] = 0;
        worst_mtr = 0;
        worst_k = 0;
        worst_i = 0;
      end
      for (int i = 0; i < LANES; i++) begin
        bit code_bit;
        code_bit = wr_nrz[i] ^ nrz_prev;
        nrz_prev = wr_nrz[i];
        if (position >= DATA_OFFSET && position < DATA_END) begin
          ones = code_bit ? ones + 1 : 0;
          zeros = code_bit ? 0 : zeros + 1;
          interleave_zeros[position%2] = code_bit ? 0 : interleave_zeros[position%2] + 1;
          if (ones > worst_mtr) worst_mtr = ones;
          if (zeros > worst_k) worst_k = zeros;
          if (interleave_zeros[position%2] > worst_i) worst_i = interleave_zeros[position%2];
          if (ones > LIMIT_MTR) $error("data field MTR run %0d at bit %0d", ones, position);
          if (zeros > LIMIT_K) $error("data field k run %0d at bit %0d", zeros, position);
          if (interleave_zeros[position%2] > LIMIT_I)
            $error("data field I run %0d at bit %0d", interleave_zeros[position%2], position);
        end
        position++;
      end
    end else if (active) begin
      active = 0;
      sectors++;
      $display("  field monitor: sector %0d runs MTR %0d, k %0d, I %0d", sectors, worst_mtr,
               worst_k, worst_i);
    end
  end

endmodule
