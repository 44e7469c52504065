// Descriptor queue in gate order

module crz_manager_desc #(
    parameter int unsigned ENTRIES = 16
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     push,
    input  logic                                     push_complete,
    input  crz_pkg::crz_desc_t                       push_desc,
    output logic               [$clog2(ENTRIES)-1:0] push_index,
    output logic                                     full,
    output logic                                     drop,
    input  logic                                     fill,
    input  logic               [$clog2(ENTRIES)-1:0] fill_index,
    input  crz_pkg::crz_desc_t                       fill_desc,
    output logic                                     out_valid,
    output crz_pkg::crz_desc_t                       out_desc,
    input  logic                                     out_ready
);
  import crz_pkg::*;

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  crz_desc_t [ENTRIES-1:0] entry;
  logic      [ENTRIES-1:0] complete;
  logic      [INDEX_W-1:0] write_ptr;
  logic      [INDEX_W-1:0] read_ptr;
  logic      [  INDEX_W:0] used;
  logic                    take;
  logic                    accepted;

  assign push_index = write_ptr;
  assign full = used == (INDEX_W + 1)'(ENTRIES);

  // Refuse a push at a full queue even when the head leaves in the same clock
  assign drop = push && full && !clear;
  assign accepted = out_valid && out_ready;
  assign take = (used != '0) && complete[read_ptr] && (!out_valid || out_ready) && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry <= '0;
      complete <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      used <= '0;
      out_valid <= 1'b0;
      out_desc <= '0;
    end else if (clear) begin

      // Abort every descriptor not yet accepted
      for (int e = 0; e < int'(ENTRIES); e++) begin
        entry[e].has_data <= 1'b0;
        entry[e].out_slot <= 1'b0;
        entry[e].result <= RESULT_ABORTED;
        entry[e].syndrome_ok <= 1'b0;
        entry[e].global_iters <= '0;
        entry[e].local_iters <= '0;
        entry[e].erased_bits <= '0;
        entry[e].corrected_bits <= '0;
        entry[e].retained <= 1'b0;
        complete[e] <= 1'b1;
      end
      if (out_valid) begin
        read_ptr <= read_ptr - INDEX_W'(1);
        used <= used + (INDEX_W + 1)'(1);
        entry[read_ptr-INDEX_W'(1)] <= out_desc;
        entry[read_ptr-INDEX_W'(1)].has_data <= 1'b0;
        entry[read_ptr-INDEX_W'(1)].out_slot <= 1'b0;
        entry[read_ptr-INDEX_W'(1)].result <= RESULT_ABORTED;
        entry[read_ptr-INDEX_W'(1)].syndrome_ok <= 1'b0;
        entry[read_ptr-INDEX_W'(1)].global_iters <= '0;
        entry[read_ptr-INDEX_W'(1)].local_iters <= '0;
        entry[read_ptr-INDEX_W'(1)].erased_bits <= '0;
        entry[read_ptr-INDEX_W'(1)].corrected_bits <= '0;
        entry[read_ptr-INDEX_W'(1)].retained <= 1'b0;
      end
      out_valid <= 1'b0;
    end else begin
      if (push && !full) begin
        entry[write_ptr] <= push_desc;
        complete[write_ptr] <= push_complete;
        write_ptr <= write_ptr + INDEX_W'(1);
      end
      if (fill) begin
        entry[fill_index] <= fill_desc;
        complete[fill_index] <= 1'b1;
      end
      if (take) begin
        out_valid <= 1'b1;
        out_desc  <= entry[read_ptr];
        read_ptr  <= read_ptr + INDEX_W'(1);
      end else if (accepted) begin
        out_valid <= 1'b0;
      end
      used <= used + (INDEX_W + 1)'(push && !full) - (INDEX_W + 1)'(take);
    end
  end

endmodule
