// Pilot tracker

module hm_track
  import hm_pkg::*;
  import hm_chest_pkg::*;
  import hm_track_pkg::*;
#(
    // Both builds share one tracker
    /* verilator lint_off UNUSEDPARAM */
    parameter hm_build_t Build   = HmBuildDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type       pilot_t = hm_pilot_t,
    parameter type       desc_t  = hm_desc_t,
    parameter type       corr_t  = hm_track_corr_t,
    parameter type       upd_t   = hm_nco_update_t,
    parameter type       shift_t = hm_window_shift_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Only the geometry, the period and the pilot map of a slot are read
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
    output upd_t          upd_o,
    output logic          shift_valid_o,
    output shift_t        shift_o
);

  localparam int unsigned PartWidth = HmTrackPartWidth;
  localparam int unsigned VectorWidth = HmTrackTurnedWidth + hm_clog2(HmMaxPilotPairs);
  localparam int unsigned CpeStages = 12;
  localparam int unsigned SpacingWidth = 7;
  localparam int unsigned ReleaseWidth = hm_clog2(HmTrackLatency);
  localparam logic signed [HmEqWidth-1:0] PhasorOne = 16'sd16384;

  // Fields kept from a frame descriptor
  typedef struct packed {
    logic load;
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    logic [HmSymIdxWidth-1:0] symbol;
    logic signed [HmFreqWidth-1:0] freq;
    logic [HmTimeWidth-1:0] first_time;
  } meta_t;

  typedef struct packed {
    logic bank;
    logic no_pilot;
  } phasor_user_t;

  // Decide at the first beat whether the frame loads its context
  logic context_loaded_q[2];
  logic [HmBurstIdWidth-1:0] context_burst_q[2];
  logic desc_load;

  assign desc_load = !context_loaded_q[pilot_desc_i.replay] ||
      context_burst_q[pilot_desc_i.replay] != pilot_desc_i.burst_id || pilot_desc_i.symbol == '0;

  // Hold the descriptor of the frame in flight
  meta_t meta_q;
  logic  negative_q;
  meta_t meta;
  logic  negative;

  assign meta = pilot_desc_valid_i ?
      '{
          load: desc_load,
          replay: pilot_desc_i.replay,
          burst_id: pilot_desc_i.burst_id,
          slot: pilot_desc_i.slot,
          symbol: pilot_desc_i.symbol,
          freq: pilot_desc_i.freq,
          first_time: pilot_desc_i.first_time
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

  // Alternate the result banks from frame to frame
  logic bank_q;
  logic frame_end;

  assign frame_end = pilot_valid_i && pilot_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (frame_end) begin
      bank_q <= !bank_q;
    end
  end

  // Keep the descriptor with its bank
  meta_t meta_bank_q[2];

  always_ff @(posedge clk_i) begin
    if (frame_end) begin
      meta_bank_q[bank_q] <= meta;
    end
  end

  // Form the difference and sum of each pair
  logic beat_valid_q;
  hm_track_beat_t beat_q;
  logic signed [HmBinWidth-1:0] pilot_bin;

  assign pilot_bin = cfg_slots_i[meta.slot].pilot_bin[pilot_i.pair[HmPilotCountWidth-2:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= pilot_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q.first <= pilot_i.first;
    beat_q.last <= pilot_i.last;
    beat_q.bank <= bank_q;
    beat_q.negative <= negative;
    beat_q.center <= (HmTrackCenterWidth'(pilot_bin) <<< 1) + 1'b1;
    beat_q.delta.re <= PartWidth'(pilot_i.lower_re) - PartWidth'(pilot_i.upper_re);
    beat_q.delta.im <= PartWidth'(pilot_i.lower_im) - PartWidth'(pilot_i.upper_im);
    beat_q.total.re <= PartWidth'(pilot_i.lower_re) + PartWidth'(pilot_i.upper_re);
    beat_q.total.im <= PartWidth'(pilot_i.lower_im) + PartWidth'(pilot_i.upper_im);
    beat_q.ramp <= '0;
  end

  // Predict the frame's slope from its context at the first beat
  // Only the geometry of the slot is read here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t desc_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmTrackLengthWidth-1:0] desc_length;
  logic signed [HmTrackSlopeWidth-1:0] ramp_slope;

  assign desc_cfg = cfg_slots_i[pilot_desc_i.slot];
  assign desc_length = (HmTrackLengthWidth'(1) << desc_cfg.fft_log2) +
      HmTrackLengthWidth'(desc_cfg.cp_len);

  // Turn each pair back by the predicted ramp
  logic ramp_valid;
  hm_track_beat_t ramp_beat;
  logic turned_valid;
  logic turned_first;
  logic turned_last;
  logic turned_bank;
  logic turned_negative;
  logic signed [HmTrackTurnedWidth-1:0] turned_re;
  logic signed [HmTrackTurnedWidth-1:0] turned_im;

  hm_track_ramp #(
      .beat_t(hm_track_beat_t)
  ) u_ramp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_valid_i     (beat_valid_q),
      .beat_i           (beat_q),
      .slope_i          (ramp_slope),
      .ramp_valid_o     (ramp_valid),
      .ramp_beat_o      (ramp_beat),
      .turned_valid_o   (turned_valid),
      .turned_first_o   (turned_first),
      .turned_last_o    (turned_last),
      .turned_bank_o    (turned_bank),
      .turned_negative_o(turned_negative),
      .turned_re_o      (turned_re),
      .turned_im_o      (turned_im)
  );

  // Sum the pilot vector, signed by the polarity
  logic signed [VectorWidth-1:0] vector_re_q;
  logic signed [VectorWidth-1:0] vector_im_q;
  logic signed [VectorWidth-1:0] vector_next_re;
  logic signed [VectorWidth-1:0] vector_next_im;
  logic launch_q;
  logic launch_bank_q;

  assign vector_next_re = (turned_first ? '0 : vector_re_q) +
      (turned_negative ? -VectorWidth'(turned_re) : VectorWidth'(turned_re));
  assign vector_next_im = (turned_first ? '0 : vector_im_q) +
      (turned_negative ? -VectorWidth'(turned_im) : VectorWidth'(turned_im));

  always_ff @(posedge clk_i) begin
    if (turned_valid) begin
      vector_re_q   <= vector_next_re;
      vector_im_q   <= vector_next_im;
      launch_bank_q <= turned_bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= turned_valid && turned_last;
    end
  end

  // Find the common phase error and its correcting phasor
  phasor_user_t launch_user;
  logic angle_valid;
  phasor_user_t angle_user;
  logic signed [HmPhaseWidth-1:0] phasor_angle;
  logic phasor_valid;
  phasor_user_t phasor_user;
  logic signed [HmEqWidth-1:0] phasor_cos;
  logic signed [HmEqWidth-1:0] phasor_sin;

  // Mark a zero pilot vector, whose CORDIC angle is meaningless
  assign launch_user = '{bank: launch_bank_q, no_pilot: vector_re_q == '0 && vector_im_q == '0};

  hm_track_phasor #(
      .InWidth(VectorWidth),
      .Stages (CpeStages),
      .Negate (1'b1),
      .T      (phasor_user_t)
  ) u_phasor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (launch_q),
      .in_user_i    (launch_user),
      .re_i         (vector_re_q),
      .im_i         (vector_im_q),
      .angle_valid_o(angle_valid),
      .angle_user_o (angle_user),
      .angle_o      (phasor_angle),
      .out_valid_o  (phasor_valid),
      .out_user_o   (phasor_user),
      .cos_o        (phasor_cos),
      .sin_o        (phasor_sin)
  );

  // Estimate the SNR
  logic [2*PartWidth-1:0] energy_re;
  logic [2*PartWidth-1:0] energy_im;
  logic snr_valid;
  logic snr_bank;
  logic [HmSnrWidth-1:0] snr;

  hm_track_snr #(
      .beat_t(hm_track_beat_t)
  ) u_snr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_valid_i     (beat_valid_q),
      .beat_i           (beat_q),
      .delta_square_re_i(energy_re),
      .delta_square_im_i(energy_im),
      .snr_valid_o      (snr_valid),
      .snr_bank_o       (snr_bank),
      .snr_o            (snr)
  );

  // Sum the pair estimates over the frame
  logic pair_valid;
  logic pair_bank;
  logic signed [HmTrackPairSumWidth-1:0] pair_sum;
  logic [HmTrackCountWidth-1:0] pair_count;

  hm_track_pair #(
      .beat_t(hm_track_beat_t)
  ) u_pair (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_q),
      .beat_i      (beat_q),
      .energy_re_o (energy_re),
      .energy_im_o (energy_im),
      .pair_valid_o(pair_valid),
      .pair_bank_o (pair_bank),
      .pair_sum_o  (pair_sum),
      .pair_count_o(pair_count)
  );

  // Keep the early results with their bank
  logic [HmSnrWidth-1:0] snr_bank_q[2];
  logic signed [HmTrackPairSumWidth-1:0] pair_sum_bank_q[2];
  logic [HmTrackCountWidth-1:0] pair_count_bank_q[2];
  logic signed [HmEqWidth-1:0] cos_bank_q[2];
  logic signed [HmEqWidth-1:0] sin_bank_q[2];

  always_ff @(posedge clk_i) begin
    if (snr_valid) begin
      snr_bank_q[snr_bank] <= snr;
    end
    if (pair_valid) begin
      pair_sum_bank_q[pair_bank]   <= pair_sum;
      pair_count_bank_q[pair_bank] <= pair_count;
    end
    if (phasor_valid) begin
      cos_bank_q[phasor_user.bank] <= phasor_user.no_pilot ? PhasorOne : phasor_cos;
      sin_bank_q[phasor_user.bank] <= phasor_user.no_pilot ? '0 : phasor_sin;
    end
  end

  // Hand the frame to the context stages at its common phase angle. The phasor follows in
  // parallel, because only the angle is needed there.
  meta_t phase_meta;
  // Only the geometry and the period of the slot are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t phase_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmPhaseWidth-1:0] phase_angle;
  hm_track_frame_t frame;
  logic stage_bank_q;

  assign phase_meta = meta_bank_q[angle_user.bank];
  assign phase_cfg = cfg_slots_i[phase_meta.slot];
  assign phase_angle = angle_user.no_pilot ? '0 : phasor_angle;

  assign frame = '{
          bank: angle_user.bank,
          replay: phase_meta.replay,
          load: phase_meta.load,
          burst_id: phase_meta.burst_id,
          symbol: phase_meta.symbol,
          freq: phase_meta.freq,
          first_time: phase_meta.first_time,
          angle: phase_angle,
          fft_log2: phase_cfg.fft_log2,
          length:
          (
          HmTrackLengthWidth'(1) << phase_cfg.fft_log2
          ) +
          HmTrackLengthWidth
          '(
          phase_cfg.cp_len
          ),
          period: phase_cfg.track_period,
          pair_sum: pair_sum_bank_q[angle_user.bank],
          pair_count: pair_count_bank_q[angle_user.bank]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_loaded_q <= '{default: 1'b0};
      context_burst_q  <= '{default: '0};
      stage_bank_q     <= 1'b0;
    end else if (angle_valid) begin
      context_loaded_q[phase_meta.replay] <= 1'b1;
      context_burst_q[phase_meta.replay]  <= phase_meta.burst_id;
      stage_bank_q                        <= angle_user.bank;
    end
  end

  // Share one reciprocal between the line fit and the offset loop
  logic slope_recip_valid;
  logic [HmTrackDivisorWidth-1:0] slope_divisor;
  logic offset_recip_valid;
  logic [HmTrackDivisorWidth-1:0] offset_divisor;
  logic [HmTrackDivisorWidth:0] recip;
  /* verilator lint_off UNUSEDSIGNAL */
  logic recip_valid_unused;
  logic recip_user_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  hm_track_recip #(
      .Width(HmTrackDivisorWidth),
      .T    (logic)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slope_recip_valid || offset_recip_valid),
      .in_user_i  (1'b0),
      .d_i        (slope_recip_valid ? slope_divisor : offset_divisor),
      .out_valid_o(recip_valid_unused),
      .out_user_o (recip_user_unused),
      .q_o        (recip)
  );

  // Share one multiplier between the line fit and the offset loop
  logic slope_mult_valid;
  logic signed [HmTrackFactorWidth-1:0] slope_mult_a;
  logic signed [HmTrackScaleWidth-1:0] slope_mult_b;
  logic offset_mult_valid;
  logic signed [HmTrackFactorWidth-1:0] offset_mult_a;
  logic signed [HmTrackScaleWidth-1:0] offset_mult_b;
  logic signed [HmTrackProductWidth-1:0] product;

  hm_mult #(
      .AWidth(HmTrackFactorWidth),
      .BWidth(HmTrackScaleWidth)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (slope_mult_valid ? slope_mult_a : offset_mult_a),
      .b_i  (slope_mult_valid ? slope_mult_b : offset_mult_b),
      .p_o  (product)
  );

  // Measure the phase slope
  logic measured_valid;
  logic signed [HmTrackSlopeWidth-1:0] measured_slope;

  hm_track_slope #(
      .beat_t(hm_track_beat_t)
  ) u_slope (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (ramp_valid),
      .beat_i         (ramp_beat),
      .phase_valid_i  (angle_valid),
      .phase_bank_i   (angle_user.bank),
      .phase_i        (phase_angle[HmPhaseWidth-1-:16]),
      .recip_valid_o  (slope_recip_valid),
      .recip_divisor_o(slope_divisor),
      .recip_i        (recip),
      .mult_valid_o   (slope_mult_valid),
      .mult_a_o       (slope_mult_a),
      .mult_b_o       (slope_mult_b),
      .product_i      (product),
      .slope_valid_o  (measured_valid),
      .slope_o        (measured_slope)
  );

  // Track the slope and order window shifts
  logic drift_valid;
  logic signed [HmTrackSlopeWidth-1:0] drift_slope;
  logic order_valid;
  shift_t order;

  hm_track_drift #(
      .frame_t(hm_track_frame_t),
      .shift_t(shift_t)
  ) u_drift (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .predict_valid_i   (pilot_desc_valid_i),
      .predict_replay_i  (pilot_desc_i.replay),
      .predict_load_i    (desc_load),
      .predict_time_i    (pilot_desc_i.first_time),
      .predict_length_i  (desc_length),
      .predict_fft_log2_i(desc_cfg.fft_log2),
      .predict_slope_o   (ramp_slope),
      .frame_valid_i     (angle_valid),
      .frame_i           (frame),
      .slope_valid_i     (measured_valid),
      .slope_i           (measured_slope),
      .result_valid_o    (drift_valid),
      .result_slope_o    (drift_slope),
      .shift_valid_o     (order_valid),
      .shift_o           (order)
  );

  // Close the residual-offset loop
  logic update_valid;
  upd_t update;

  hm_track_offset #(
      .frame_t(hm_track_frame_t),
      .upd_t  (upd_t)
  ) u_offset (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_valid_i  (angle_valid),
      .frame_i        (frame),
      .recip_valid_o  (offset_recip_valid),
      .recip_divisor_o(offset_divisor),
      .recip_i        (recip),
      .mult_valid_o   (offset_mult_valid),
      .mult_a_o       (offset_mult_a),
      .mult_b_o       (offset_mult_b),
      .product_i      (product),
      .upd_valid_o    (update_valid),
      .upd_o          (update)
  );

  // Keep the late results with their bank
  logic signed [HmTrackSlopeWidth-1:0] slope_bank_q[2];
  logic update_pending_q[2];
  upd_t update_bank_q[2];
  logic order_pending_q[2];
  shift_t order_bank_q[2];
  logic out_valid;
  logic out_bank;

  always_ff @(posedge clk_i) begin
    if (drift_valid) begin
      slope_bank_q[stage_bank_q] <= drift_slope;
    end
    if (update_valid) begin
      update_bank_q[stage_bank_q] <= update;
    end
    if (order_valid) begin
      order_bank_q[stage_bank_q] <= order;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_pending_q <= '{default: 1'b0};
      order_pending_q  <= '{default: 1'b0};
    end else begin
      if (angle_valid) begin
        update_pending_q[angle_user.bank] <= 1'b0;
        order_pending_q[angle_user.bank]  <= 1'b0;
      end
      if (update_valid) begin
        update_pending_q[stage_bank_q] <= 1'b1;
      end
      if (order_valid) begin
        order_pending_q[stage_bank_q] <= 1'b1;
      end
      if (out_valid) begin
        update_pending_q[out_bank] <= 1'b0;
        order_pending_q[out_bank]  <= 1'b0;
      end
    end
  end

  // Release every result of a frame together, a fixed time after its last beat
  logic   corr_valid_q;
  corr_t  corr_q;
  logic   upd_valid_q;
  upd_t   upd_q;
  logic   shift_valid_q;
  shift_t shift_q;

  // Drop an order whose landing symbol does not fit the index. No burst reaches it.
  logic   order_fits;

  assign order_fits = 32'(meta_bank_q[out_bank].symbol) + HmTrackLead < 2 ** HmSymIdxWidth;

  // Count down the latency in each bank. A bank is free again long before its next frame ends.
  logic release_active_q[2];
  logic [ReleaseWidth-1:0] release_count_q[2];
  logic release_done[2];

  for (genvar b = 0; b < 2; b++) begin : g_release
    assign release_done[b] = release_active_q[b] && release_count_q[b] == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_active_q[b] <= 1'b0;
        release_count_q[b]  <= '0;
      end else if (frame_end && bank_q == 1'(b)) begin
        release_active_q[b] <= 1'b1;
        release_count_q[b]  <= ReleaseWidth'(HmTrackLatency - 2);
      end else if (release_done[b]) begin
        release_active_q[b] <= 1'b0;
      end else if (release_active_q[b]) begin
        release_count_q[b] <= release_count_q[b] - 1'b1;
      end
    end
  end

  assign out_valid = release_done[0] || release_done[1];
  assign out_bank  = release_done[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_q  <= 1'b0;
      upd_valid_q   <= 1'b0;
      shift_valid_q <= 1'b0;
    end else begin
      corr_valid_q  <= out_valid;
      upd_valid_q   <= out_valid && update_pending_q[out_bank] && order_fits;
      shift_valid_q <= out_valid && order_pending_q[out_bank] && order_fits;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      corr_q <= '{
          replay: meta_bank_q[out_bank].replay,
          burst_id: meta_bank_q[out_bank].burst_id,
          symbol: meta_bank_q[out_bank].symbol,
          cpe_cos: cos_bank_q[out_bank],
          cpe_sin: sin_bank_q[out_bank],
          slope: slope_bank_q[out_bank],
          snr: snr_bank_q[out_bank]
      };
      upd_q <= update_bank_q[out_bank];
      shift_q <= order_bank_q[out_bank];
    end
  end

  assign corr_valid_o  = corr_valid_q;
  assign corr_o        = corr_q;
  assign upd_valid_o   = upd_valid_q;
  assign upd_o         = upd_q;
  assign shift_valid_o = shift_valid_q;
  assign shift_o       = shift_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  logic [SpacingWidth-1:0] since_last_q;
  logic [SpacingWidth-1:0] since_angle_q;
  logic [SpacingWidth-1:0] since_phase_q;
  logic [SpacingWidth-1:0] since_drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q  <= '1;
      since_angle_q <= '1;
      since_phase_q <= '1;
      since_drift_q <= '1;
    end else begin
      since_last_q <= frame_end ? '0 : (since_last_q != '1) ? since_last_q + 1'b1 : since_last_q;
      since_angle_q <= angle_valid ? '0 :
          (since_angle_q != '1) ? since_angle_q + 1'b1 : since_angle_q;
      since_phase_q <= phasor_valid ? '0 :
          (since_phase_q != '1) ? since_phase_q + 1'b1 : since_phase_q;
      since_drift_q <= drift_valid ? '0 :
          (since_drift_q != '1) ? since_drift_q + 1'b1 : since_drift_q;
    end
  end

  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (checks_off)
      pilot_desc_valid_i == (pilot_valid_i && pilot_i.first));

  // The prediction reads the previous frame's state at the first beat
  a_frame_gap :
  assert property (@(posedge clk_i) disable iff (checks_off)
      pilot_desc_valid_i |-> 32'(since_last_q) >= HmTrackFrameGap - 1);

  a_pair_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      pilot_valid_i |-> 32'(pilot_i.pair) < HmMaxPilotPairs);

  // Every result of a frame is in its bank before the release
  a_results_in_time :
  assert property (@(posedge clk_i) disable iff (checks_off)
      out_valid |-> since_phase_q < 7'(HmTrackLatency) && since_drift_q < 7'(HmTrackLatency) &&
      since_angle_q > since_drift_q && since_angle_q > since_phase_q);

  // The line fit asks soon after the last beat and the offset loop after the common phase
  a_recip_alone :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(slope_recip_valid && offset_recip_valid));

  // The offset loop and the line fit take the multiplier on fixed clocks after the common phase
  a_mult_alone :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(slope_mult_valid && offset_mult_valid));

  a_release_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
      frame_end |-> !release_active_q[bank_q]);

  a_orders_with_correction :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (upd_valid_o || shift_valid_o) |-> corr_valid_o && !corr_o.replay);

  a_order_symbol :
  assert property (@(posedge clk_i) disable iff (checks_off)
      upd_valid_o |-> upd_o.symbol == corr_o.symbol + HmSymIdxWidth'(HmTrackLead) &&
      upd_o.burst_id == corr_o.burst_id);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
