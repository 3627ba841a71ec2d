// Pilot SNR estimate

module hm_track_snr
  import hm_pkg::*;
  import hm_track_pkg::*;
#(
    parameter type beat_t = hm_track_beat_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           beat_valid_i,
    // The pair centre and polarity feed the other estimators
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                          beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [2*HmTrackPartWidth-1:0] delta_square_re_i,
    input  logic  [2*HmTrackPartWidth-1:0] delta_square_im_i,
    output logic                           snr_valid_o,
    output logic                           snr_bank_o,
    output logic  [        HmSnrWidth-1:0] snr_o
);

  localparam int unsigned PartWidth = HmTrackPartWidth;
  localparam int unsigned SquareWidth = 2 * PartWidth;
  localparam int unsigned PowerWidth = SquareWidth + 1 + hm_clog2(HmMaxPilotPairs);
  localparam int unsigned RatioWidth = PowerWidth + 1;
  localparam int unsigned ZeroWidth = hm_clog2(RatioWidth + 1);
  localparam int unsigned LogWidth = 13;
  localparam int unsigned FracBits = 6;
  localparam int unsigned ScaleBits = 12;
  localparam int unsigned ScaleWidth = 11;
  localparam int unsigned ProductWidth = LogWidth + ScaleWidth + 1;
  localparam int unsigned MultLatency = 2;
  localparam logic [ScaleWidth:0] DbScale = 12'd771;
  localparam logic [HmSnrWidth-1:0] SnrMax = '1;

  // log2(1 + (j + 0.5) / 64) in units of 1/64
  localparam logic [FracBits:0] LogTable[2**FracBits] = '{
      7'd1,
      7'd2,
      7'd4,
      7'd5,
      7'd6,
      7'd8,
      7'd9,
      7'd10,
      7'd12,
      7'd13,
      7'd14,
      7'd15,
      7'd16,
      7'd18,
      7'd19,
      7'd20,
      7'd21,
      7'd22,
      7'd23,
      7'd25,
      7'd26,
      7'd27,
      7'd28,
      7'd29,
      7'd30,
      7'd31,
      7'd32,
      7'd33,
      7'd34,
      7'd35,
      7'd36,
      7'd37,
      7'd38,
      7'd39,
      7'd40,
      7'd41,
      7'd42,
      7'd43,
      7'd43,
      7'd44,
      7'd45,
      7'd46,
      7'd47,
      7'd48,
      7'd49,
      7'd50,
      7'd50,
      7'd51,
      7'd52,
      7'd53,
      7'd54,
      7'd55,
      7'd55,
      7'd56,
      7'd57,
      7'd58,
      7'd58,
      7'd59,
      7'd60,
      7'd61,
      7'd61,
      7'd62,
      7'd63,
      7'd64
  };

  // Latch the bank of the frame. Its code is out long before the next frame's last beat.
  logic bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (beat_valid_i && beat_i.last) begin
      bank_q <= beat_i.bank;
    end
  end

  // Sum the pilot and noise powers
  logic [SquareWidth-1:0] square[4];
  logic power_valid;
  logic power_first;
  logic power_last;
  logic [PowerWidth-1:0] pilot_power_q;
  logic [PowerWidth-1:0] noise_power_q;
  logic [PowerWidth-1:0] pilot_next;
  logic [PowerWidth-1:0] noise_next;
  logic powers_done_q;

  // Take the difference squares from the pair estimator, which forms them on the same clock
  assign square[0] = delta_square_re_i;
  assign square[1] = delta_square_im_i;

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_square_sum_re (
      .clk_i(clk_i),
      .a_i  (beat_i.total.re),
      .b_i  (beat_i.total.re),
      .p_o  (square[2])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_square_sum_im (
      .clk_i(clk_i),
      .a_i  (beat_i.total.im),
      .b_i  (beat_i.total.im),
      .p_o  (square[3])
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_power_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_i),
      .q_o   (power_valid)
  );

  hm_delay #(
      .Width(2),
      .Depth(MultLatency)
  ) u_power_flags (
      .clk_i(clk_i),
      .d_i  ({beat_i.first, beat_i.last}),
      .q_o  ({power_first, power_last})
  );

  assign pilot_next = (power_first ? '0 : pilot_power_q) + PowerWidth'(square[0]) +
      PowerWidth'(square[1]);
  assign noise_next = (power_first ? '0 : noise_power_q) + PowerWidth'(square[2]) +
      PowerWidth'(square[3]);

  always_ff @(posedge clk_i) begin
    if (power_valid) begin
      pilot_power_q <= pilot_next;
      noise_power_q <= noise_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      powers_done_q <= 1'b0;
    end else begin
      powers_done_q <= power_valid && power_last;
    end
  end

  // Form the ratio terms
  logic ratio_valid_q;
  logic signed [RatioWidth-1:0] numerator;
  logic [RatioWidth-1:0] numerator_q;
  logic [RatioWidth-1:0] denominator_q;
  logic no_signal_q;
  logic no_noise_q;

  assign numerator = RatioWidth'(pilot_power_q) - RatioWidth'(noise_power_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_valid_q <= 1'b0;
    end else begin
      ratio_valid_q <= powers_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    numerator_q <= (numerator > 0) ? RatioWidth'(numerator) : '0;
    denominator_q <= RatioWidth'(noise_power_q) << 1;
    no_signal_q <= numerator <= 0;
    no_noise_q <= noise_power_q == '0;
  end

  // Take the logarithms of both terms
  logic log_valid;
  logic [1:0] log_flags;
  logic [RatioWidth-1:0] numerator_norm;
  logic [RatioWidth-1:0] denominator_norm;
  logic [ZeroWidth-1:0] numerator_zeros;
  logic [ZeroWidth-1:0] denominator_zeros;
  logic log_valid_q;
  logic no_signal_log_q;
  logic no_noise_log_q;
  logic [LogWidth-1:0] numerator_log_q;
  logic [LogWidth-1:0] denominator_log_q;

  hm_normalize #(
      .Width(RatioWidth),
      .T    (logic [1:0])
  ) u_norm_numerator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ratio_valid_q),
      .in_user_i  ({no_signal_q, no_noise_q}),
      .value_i    (numerator_q),
      .out_valid_o(log_valid),
      .out_user_o (log_flags),
      .norm_o     (numerator_norm),
      .shift_o    (numerator_zeros)
  );

  // Valid and flags travel with the numerator
  /* verilator lint_off UNUSEDSIGNAL */
  logic denominator_valid_unused;
  logic [1:0] denominator_flags_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  hm_normalize #(
      .Width(RatioWidth),
      .T    (logic [1:0])
  ) u_norm_denominator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ratio_valid_q),
      .in_user_i  ('0),
      .value_i    (denominator_q),
      .out_valid_o(denominator_valid_unused),
      .out_user_o (denominator_flags_unused),
      .norm_o     (denominator_norm),
      .shift_o    (denominator_zeros)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= log_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    no_signal_log_q <= log_flags[1];
    no_noise_log_q <= log_flags[0];
    numerator_log_q <= log_value(numerator_norm, numerator_zeros);
    denominator_log_q <= log_value(denominator_norm, denominator_zeros);
  end

  // Only the six bits below the leading one enter the table
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LogWidth-1:0] log_value(input logic [RatioWidth-1:0] norm,
                                                    input logic [ZeroWidth-1:0] zeros);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LogWidth-1:0] whole;
    whole = LogWidth'(RatioWidth - 1) - LogWidth'(zeros);
    return (whole << FracBits) + LogWidth'(LogTable[norm[RatioWidth-2-:FracBits]]);
  endfunction

  // Scale the difference by 10 log10(2) to quarter decibels
  logic signed [LogWidth-1:0] log_difference_q;
  logic difference_valid_q;
  logic no_signal_difference_q;
  logic no_noise_difference_q;
  logic signed [ProductWidth-1:0] scaled;
  logic scaled_valid;
  logic [1:0] scaled_flags;
  logic signed [ProductWidth-1:0] rounded;
  logic [HmSnrWidth-1:0] snr_q;
  logic snr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      difference_valid_q <= 1'b0;
    end else begin
      difference_valid_q <= log_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    log_difference_q <= numerator_log_q - denominator_log_q;
    no_signal_difference_q <= no_signal_log_q;
    no_noise_difference_q <= no_noise_log_q;
  end

  hm_mult #(
      .AWidth(LogWidth),
      .BWidth(ScaleWidth + 1)
  ) u_db (
      .clk_i(clk_i),
      .a_i  (log_difference_q),
      .b_i  (DbScale),
      .p_o  (scaled)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_db_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (difference_valid_q),
      .q_o   (scaled_valid)
  );

  hm_delay #(
      .Width(2),
      .Depth(MultLatency)
  ) u_db_flags (
      .clk_i(clk_i),
      .d_i  ({no_signal_difference_q, no_noise_difference_q}),
      .q_o  (scaled_flags)
  );

  assign rounded = (scaled + ProductWidth'(2 ** (ScaleBits - 1))) >>> ScaleBits;

  // Saturate the code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snr_valid_q <= 1'b0;
    end else begin
      snr_valid_q <= scaled_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snr_q <= '0;
    end else if (scaled_valid) begin
      if (scaled_flags[1]) begin
        snr_q <= '0;
      end else if (scaled_flags[0]) begin
        snr_q <= SnrMax;
      end else if (rounded < 0) begin
        snr_q <= '0;
      end else if (rounded > ProductWidth'(SnrMax)) begin
        snr_q <= SnrMax;
      end else begin
        snr_q <= HmSnrWidth'(rounded);
      end
    end
  end

  assign snr_valid_o = snr_valid_q;
  assign snr_bank_o  = bank_q;
  assign snr_o       = snr_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Every code belongs to the frame whose bank was latched
  a_one_frame_in_flight :
  assert property (@(posedge clk_i) disable iff (checks_off)
      powers_done_q |-> !(beat_valid_i && beat_i.last));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
