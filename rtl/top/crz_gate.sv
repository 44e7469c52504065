// Read and write gate qualification

module crz_gate
  import crz_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                chan_rst,
    input  logic                rd_gate_in,
    input  logic                wr_gate_in,
           crz_zone_ctl_if.gate zone,
           crz_gate_if.src      rd,
           crz_gate_if.src      wr,
    output logic                overlap_event
);

  logic rd_level;
  logic wr_level;
  logic rd_prev;
  logic wr_prev;
  logic rd_mask;
  logic wr_mask;
  logic rd_active;
  logic wr_active;
  logic rd_rise;
  logic wr_rise;
  logic rd_busy_other;
  logic wr_busy_other;
  logic rd_accept;
  logic wr_accept;
  logic rd_ignore;
  logic wr_ignore;
  crz_result_e rd_ignore_result;
  crz_result_e wr_ignore_result;
  logic [SEQ_W-1:0] rd_seq;
  logic [SEQ_W-1:0] wr_seq;
  crz_tag_t start_tag;

  // Register the gate pins; they are sampled through reset so that the level at the end of a
  // reset is known
  always_ff @(posedge clk) begin
    rd_level <= rd_gate_in;
    wr_level <= wr_gate_in;
    rd_prev  <= rd_level;
    wr_prev  <= wr_level;
  end

  // Mask a gate that is high in the last clock of a reset until it falls
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      rd_mask <= 1'b1;
      wr_mask <= 1'b1;
    end else begin
      rd_mask <= rd_mask & rd_level;
      wr_mask <= wr_mask & wr_level;
    end
  end

  // Detect rises; a masked gate never rises
  assign rd_rise = rd_level & ~rd_prev & ~rd_mask & ~chan_rst;
  assign wr_rise = wr_level & ~wr_prev & ~wr_mask & ~chan_rst;

  // A rise while the other gate is high is ignored; on a tie the read gate wins
  assign rd_busy_other = wr_level & wr_prev;
  assign wr_busy_other = rd_level;

  always_comb begin
    rd_accept = 1'b0;
    rd_ignore = 1'b0;
    rd_ignore_result = RESULT_GATE_OVERLAP;
    if (rd_rise) begin
      if (rd_busy_other) begin
        rd_ignore = 1'b1;
      end else if (zone.pending_loading) begin
        rd_ignore = 1'b1;
        rd_ignore_result = RESULT_ZONE_NOT_READY;
      end else begin
        rd_accept = 1'b1;
      end
    end
  end

  always_comb begin
    wr_accept = 1'b0;
    wr_ignore = 1'b0;
    wr_ignore_result = RESULT_GATE_OVERLAP;
    if (wr_rise) begin
      if (wr_busy_other) begin
        wr_ignore = 1'b1;
      end else if (zone.pending_loading) begin
        wr_ignore = 1'b1;
        wr_ignore_result = RESULT_ZONE_NOT_READY;
      end else begin
        wr_accept = 1'b1;
      end
    end
  end

  // Take the pending bank at an accepted start
  assign zone.take = rd_accept | wr_accept;

  always_comb begin
    start_tag.start = 1'b1;
    start_tag.bank  = zone.pending_valid ? ~zone.active_bank : zone.active_bank;
    start_tag.zone  = zone.pending_valid ? zone.pending_zone : zone.active_zone;
    start_tag.retry = zone.retry;
  end

  // Track accepted gates and number every gate that gets a status
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      rd_active <= 1'b0;
      wr_active <= 1'b0;
    end else begin
      rd_active <= rd_accept | (rd_active & rd_level);
      wr_active <= wr_accept | (wr_active & wr_level);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_seq <= '0;
      wr_seq <= '0;
    end else begin
      if (rd.start || rd.ignore) rd_seq <= rd_seq + 1'b1;
      if (wr.start || wr.ignore) wr_seq <= wr_seq + 1'b1;
    end
  end

  // Drive the qualified gates one clock after the pins
  always_ff @(posedge clk) begin
    if (!rst_n || chan_rst) begin
      rd.gate          <= 1'b0;
      rd.start         <= 1'b0;
      rd.ignore        <= 1'b0;
      rd.ignore_result <= RESULT_GATE_OVERLAP;
      rd.tag           <= '0;
      wr.gate          <= 1'b0;
      wr.start         <= 1'b0;
      wr.ignore        <= 1'b0;
      wr.ignore_result <= RESULT_GATE_OVERLAP;
      wr.tag           <= '0;
      overlap_event    <= 1'b0;
    end else begin
      rd.gate <= rd_accept | (rd_active & rd_level);
      rd.start <= rd_accept;
      rd.ignore <= rd_ignore;
      rd.ignore_result <= rd_ignore_result;
      wr.gate <= wr_accept | (wr_active & wr_level);
      wr.start <= wr_accept;
      wr.ignore <= wr_ignore;
      wr.ignore_result <= wr_ignore_result;
      overlap_event    <= (rd_ignore & (rd_ignore_result == RESULT_GATE_OVERLAP))
                        | (wr_ignore & (wr_ignore_result == RESULT_GATE_OVERLAP));
      if (rd_accept || rd_ignore) begin
        rd.tag <= start_tag;
      end else begin
        rd.tag.start <= 1'b0;
      end
      if (wr_accept || wr_ignore) begin
        wr.tag       <= start_tag;
        wr.tag.retry <= RETRY_NORMAL;
      end else begin
        wr.tag.start <= 1'b0;
      end
    end
  end

  assign rd.seq = rd_seq;
  assign wr.seq = wr_seq;

endmodule
