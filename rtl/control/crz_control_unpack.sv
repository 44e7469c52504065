// Zone word unpacking into the parameter banks

module crz_control_unpack
  import crz_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       write,
    input  logic                       bank_select,
    input  logic      [           5:0] word,
    input  logic      [APB_DATA_W-1:0] data,
    output crz_zone_t                  bank       [2]
);

  // Build the reset parameters of both banks
  function automatic crz_zone_t default_zone();
    crz_zone_t params;
    params = '0;
    params.fe.dc_shift = 4'd8;
    params.fe.ta_threshold = 8'd255;
    params.fe.dropout_length = 5'd16;
    params.fe.guard_bits = 5'd8;
    params.eq.taps[EQ_MAIN_TAP] = EQ_TAP_W'(128);
    params.eq.lms_shift = 4'd8;
    params.eq.held_tap = EQ_HELD_W'(EQ_CURSOR_TAP);
    params.target.g[0] = TARGET_W'(1);
    params.target.g[1] = TARGET_W'(2);
    params.target.g[2] = TARGET_W'(1);
    params.gain.gain_default = GAIN_CODE_NOMINAL;
    params.gain.acq_shift = 4'd4;
    params.gain.trk_shift = 4'd8;
    params.gain.acq_level = 13'd3822;
    params.gain.acq_ripple = 3'd2;
    params.timing.kp_acq_shift = 4'd1;
    params.timing.ki_acq_shift = 4'd6;
    params.timing.kp_trk_shift = 4'd1;
    params.timing.ki_trk_shift = 4'd6;
    for (int p = 0; p < NP_PATTERNS; p++) params.sd.np[p].weight = NP_WEIGHT_W'(64);
    params.sd.llr_shift = 4'd4;
    params.fmt.sync_max_distance = 6'd4;
    params.fmt.sync_min_bits = 6'd24;
    params.fmt.preamble_threshold = 8'd32;
    params.fmt.sync_early = 8'd8;
    params.fmt.sync_late = 8'd16;
    params.dec.cap_first = ITER_W'(4);
    params.dec.cap_second = ITER_W'(4);
    params.dec.cap_first_ext = ITER_W'(12);
    params.dec.cap_second_ext = ITER_W'(8);
    return params;
  endfunction

  localparam crz_zone_t ZONE_DEFAULT = default_zone();

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank[b] <= ZONE_DEFAULT;
      end else if (write && bank_select == 1'(b)) begin
        case (word)
          6'd0: begin
            bank[b].fe.dc_shift <= data[3:0];
            bank[b].fe.asym_coef <= data[15:8];
            bank[b].fe.ta_threshold <= data[23:16];
            bank[b].fe.dropout_threshold <= data[31:24];
          end
          6'd1: begin
            bank[b].fe.dropout_length <= data[4:0];
            bank[b].fe.guard_bits <= data[12:8];
          end
          6'd2, 6'd3, 6'd4, 6'd5, 6'd6, 6'd7, 6'd8, 6'd9, 6'd10, 6'd11: begin
            bank[b].eq.taps[word-6'd2] <= data[EQ_TAP_W-1:0];
            bank[b].eq.amp[word-6'd2]  <= data[16+:EQ_AMP_W];
          end
          6'd12: begin
            bank[b].eq.lms_shift <= data[3:0];
            bank[b].eq.held_tap  <= data[4+:EQ_HELD_W];
          end
          6'd13: begin
            bank[b].target.g[0] <= data[3:0];
            bank[b].target.g[1] <= data[7:4];
            bank[b].target.g[2] <= data[11:8];
          end
          6'd14: begin
            bank[b].gain.gain_default <= data[7:0];
            bank[b].gain.acq_shift <= data[11:8];
            bank[b].gain.trk_shift <= data[15:12];
            bank[b].gain.acq_level <= data[28:16];
            bank[b].gain.acq_ripple <= data[31:29];
          end
          6'd15:   bank[b].timing.freq_default <= data[FREQ_W-1:0];
          6'd16: begin
            bank[b].timing.kp_acq_shift <= data[3:0];
            bank[b].timing.ki_acq_shift <= data[7:4];
            bank[b].timing.kp_trk_shift <= data[11:8];
            bank[b].timing.ki_trk_shift <= data[15:12];
          end
          6'd17, 6'd18, 6'd19, 6'd20, 6'd21, 6'd22, 6'd23, 6'd24: begin
            bank[b].sd.np[word-6'd17].taps[0] <= data[7:0];
            bank[b].sd.np[word-6'd17].taps[1] <= data[15:8];
            bank[b].sd.np[word-6'd17].weight <= data[23:16];
            bank[b].sd.np[word-6'd17].bias <= data[31:24];
          end
          6'd25:   bank[b].sd.llr_shift <= data[3:0];
          6'd26: begin
            bank[b].fmt.sync_max_distance <= data[5:0];
            bank[b].fmt.sync_min_bits <= data[13:8];
            bank[b].fmt.preamble_threshold <= data[23:16];
          end
          6'd27: begin
            bank[b].fmt.sync_early <= data[7:0];
            bank[b].fmt.sync_late  <= data[15:8];
          end
          6'd28: begin
            bank[b].dec.cap_first <= data[5:0];
            bank[b].dec.cap_second <= data[13:8];
            bank[b].dec.cap_first_ext <= data[21:16];
            bank[b].dec.cap_second_ext <= data[29:24];
          end
          6'd29: begin
            for (int i = 0; i < 8; i++) bank[b].wr.precomp[i] <= data[3*i+:3];
          end
          default: ;
        endcase
      end
    end
  end

endmodule
