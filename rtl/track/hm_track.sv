// Pilot tracker

module hm_track
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    // Kept for the offset loop, whose contexts depend on the build
    /* verilator lint_off UNUSEDPARAM */
    parameter hm_build_t Build   = HmBuildLarge,
    /* verilator lint_on UNUSEDPARAM */
    parameter type       pilot_t = hm_pilot_t,
    parameter type       desc_t  = hm_desc_t,
    parameter type       corr_t  = hm_track_corr_t,
    parameter type       upd_t   = hm_nco_update_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Read by the residual-offset loop, which is not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  hm_cfg_slots_t cfg_slots_i,
    input  logic          pilot_valid_i,
    input  pilot_t        pilot_i,
    input  logic          pilot_desc_valid_i,
    input  desc_t         pilot_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          corr_valid_o,
    output corr_t         corr_o,
    output logic          upd_valid_o,
    output upd_t          upd_o
);

  localparam int unsigned PartWidth = HmEqWidth + 1;
  localparam int unsigned VectorWidth = PartWidth + hm_clog2(HmMaxPilotPairs);
  localparam int unsigned SquareWidth = 2 * PartWidth;
  localparam int unsigned PowerWidth = SquareWidth + 1 + hm_clog2(HmMaxPilotPairs);
  localparam int unsigned RatioWidth = PowerWidth + 1;
  localparam int unsigned ZeroWidth = hm_clog2(RatioWidth + 1);
  localparam int unsigned LogWidth = 13;
  localparam int unsigned FracBits = 6;
  localparam int unsigned ScaleBits = 12;
  localparam int unsigned ScaleWidth = 11;
  localparam int unsigned ProductWidth = LogWidth + ScaleWidth + 1;
  localparam int unsigned CpeStages = 12;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned MinSpacing = 64;
  localparam int unsigned SpacingWidth = 7;
  localparam logic [ScaleWidth:0] DbScale = 12'd771;
  localparam logic [HmSnrWidth-1:0] SnrMax = '1;
  localparam logic signed [HmEqWidth-1:0] PhasorOne = 16'sd16384;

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

  // Fields of a frame that travel with its phasor
  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
  } meta_t;

  typedef struct packed {
    logic signed [PartWidth-1:0] re;
    logic signed [PartWidth-1:0] im;
  } part_t;

  typedef struct packed {
    meta_t meta;
    logic  no_pilot;
  } phasor_user_t;

  // Hold the descriptor of the frame in flight
  meta_t meta_q;
  logic  negative_q;
  meta_t meta;
  logic  negative;

  assign meta = pilot_desc_valid_i ?
      '{
          replay: pilot_desc_i.replay,
          burst_id: pilot_desc_i.burst_id,
          symbol: pilot_desc_i.symbol
      }
      : meta_q;
  assign negative = pilot_desc_valid_i ? seq_bit(HmBinWidth'(pilot_desc_i.symbol)) : negative_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q     <= '0;
      negative_q <= 1'b0;
    end else if (pilot_valid_i) begin
      meta_q     <= meta;
      negative_q <= negative;
    end
  end

  // Difference and sum of each pair
  logic  beat_valid_q;
  logic  beat_first_q;
  logic  beat_last_q;
  logic  beat_negative_q;
  meta_t beat_meta_q;
  part_t delta_q;
  part_t sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= pilot_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_first_q <= pilot_i.first;
    beat_last_q <= pilot_i.last;
    beat_negative_q <= negative;
    beat_meta_q <= meta;
    delta_q.re <= PartWidth'(pilot_i.lower_re) - PartWidth'(pilot_i.upper_re);
    delta_q.im <= PartWidth'(pilot_i.lower_im) - PartWidth'(pilot_i.upper_im);
    sum_q.re <= PartWidth'(pilot_i.lower_re) + PartWidth'(pilot_i.upper_re);
    sum_q.im <= PartWidth'(pilot_i.lower_im) + PartWidth'(pilot_i.upper_im);
  end

  // Pilot vector, signed by the polarity
  logic signed [VectorWidth-1:0] vector_re_q;
  logic signed [VectorWidth-1:0] vector_im_q;
  logic signed [VectorWidth-1:0] vector_next_re;
  logic signed [VectorWidth-1:0] vector_next_im;
  logic launch_q;
  meta_t launch_meta_q;

  assign vector_next_re = (beat_first_q ? '0 : vector_re_q) +
      (beat_negative_q ? -VectorWidth'(delta_q.re) : VectorWidth'(delta_q.re));
  assign vector_next_im = (beat_first_q ? '0 : vector_im_q) +
      (beat_negative_q ? -VectorWidth'(delta_q.im) : VectorWidth'(delta_q.im));

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      vector_re_q   <= vector_next_re;
      vector_im_q   <= vector_next_im;
      launch_meta_q <= beat_meta_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= beat_valid_q && beat_last_q;
    end
  end

  // Common phase error and its correcting phasor
  phasor_user_t launch_user;
  logic phasor_valid;
  phasor_user_t phasor_user;
  logic signed [31:0] phasor_angle_unused;
  logic signed [HmEqWidth-1:0] phasor_cos;
  logic signed [HmEqWidth-1:0] phasor_sin;

  // Mark a zero pilot vector, whose CORDIC angle is meaningless
  assign launch_user = '{meta: launch_meta_q, no_pilot: vector_re_q == '0 && vector_im_q == '0};

  hm_phasor #(
      .InWidth(VectorWidth),
      .Stages (CpeStages),
      .Negate (1'b1),
      .T      (phasor_user_t)
  ) u_phasor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (launch_q),
      .in_user_i  (launch_user),
      .re_i       (vector_re_q),
      .im_i       (vector_im_q),
      .out_valid_o(phasor_valid),
      .out_user_o (phasor_user),
      .angle_o    (phasor_angle_unused),
      .cos_o      (phasor_cos),
      .sin_o      (phasor_sin)
  );

  // Pilot and noise powers
  logic [SquareWidth-1:0] square[4];
  logic power_valid;
  logic power_first;
  logic power_last;
  logic [PowerWidth-1:0] pilot_power_q;
  logic [PowerWidth-1:0] noise_power_q;
  logic [PowerWidth-1:0] pilot_next;
  logic [PowerWidth-1:0] noise_next;
  logic powers_done_q;

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_square_delta_re (
      .clk_i(clk_i),
      .a_i  (delta_q.re),
      .b_i  (delta_q.re),
      .p_o  (square[0])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_square_delta_im (
      .clk_i(clk_i),
      .a_i  (delta_q.im),
      .b_i  (delta_q.im),
      .p_o  (square[1])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_square_sum_re (
      .clk_i(clk_i),
      .a_i  (sum_q.re),
      .b_i  (sum_q.re),
      .p_o  (square[2])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_square_sum_im (
      .clk_i(clk_i),
      .a_i  (sum_q.im),
      .b_i  (sum_q.im),
      .p_o  (square[3])
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_power_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_q),
      .q_o   (power_valid)
  );

  hm_delay #(
      .Width(2),
      .Depth(MultLatency)
  ) u_power_flags (
      .clk_i(clk_i),
      .d_i  ({beat_first_q, beat_last_q}),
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

  // Ratio terms of the SNR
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

  // Logarithms of both terms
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

  // Difference times 10 log10(2) in quarter decibels
  logic signed [LogWidth-1:0] log_difference_q;
  logic difference_valid_q;
  logic no_signal_difference_q;
  logic no_noise_difference_q;
  logic signed [ProductWidth-1:0] scaled;
  logic scaled_valid;
  logic [1:0] scaled_flags;
  logic signed [ProductWidth-1:0] rounded;
  logic [HmSnrWidth-1:0] snr_q;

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

  // Hold the code until the phasor of the same frame is ready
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

  // Correction
  always_comb begin
    corr_o = '0;
    corr_o.replay = phasor_user.meta.replay;
    corr_o.burst_id = phasor_user.meta.burst_id;
    corr_o.symbol = phasor_user.meta.symbol;
    corr_o.cpe_cos = phasor_user.no_pilot ? PhasorOne : phasor_cos;
    corr_o.cpe_sin = phasor_user.no_pilot ? '0 : phasor_sin;
    corr_o.slope = '0;
    corr_o.snr = snr_q;
  end

  assign corr_valid_o = phasor_valid;

  // The residual-offset loop is not built, so no update leaves
  assign upd_valid_o = 1'b0;
  assign upd_o = '0;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  logic [SpacingWidth-1:0] since_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q <= '1;
    end else if (pilot_valid_i && pilot_i.last) begin
      since_last_q <= '0;
    end else if (since_last_q != '1) begin
      since_last_q <= since_last_q + 1'b1;
    end
  end

  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) pilot_desc_valid_i == (pilot_valid_i &&
                                                                                  pilot_i.first));
  a_frame_spacing :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) pilot_valid_i && pilot_i.last |->
                   32'(since_last_q) >= MinSpacing - 1);
  a_no_update :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !upd_valid_o);
  a_pair_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) pilot_valid_i |->
                   32'(pilot_i.pair) < HmMaxPilotPairs);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
