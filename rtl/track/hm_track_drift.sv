// Slope tracking and window shift orders

module hm_track_drift
  import hm_pkg::*;
  import hm_track_pkg::*;
#(
    parameter type frame_t = hm_track_frame_t,
    parameter type shift_t = hm_window_shift_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 predict_valid_i,
    input  logic                                 predict_replay_i,
    input  logic                                 predict_load_i,
    input  logic        [       HmTimeWidth-1:0] predict_time_i,
    input  logic        [HmTrackLengthWidth-1:0] predict_length_i,
    input  logic        [    HmFftLog2Width-1:0] predict_fft_log2_i,
    output logic signed [ HmTrackSlopeWidth-1:0] predict_slope_o,
    input  logic                                 frame_valid_i,
    // The offset fields of the frame belong to the offset loop
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                               frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 slope_valid_i,
    input  logic signed [ HmTrackSlopeWidth-1:0] slope_i,
    output logic                                 result_valid_o,
    output logic signed [ HmTrackSlopeWidth-1:0] result_slope_o,
    output logic                                 shift_valid_o,
    output shift_t                               shift_o
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned StateWidth = 32;
  localparam int unsigned SlopeFraction = 8;
  localparam int unsigned GrowthFraction = 16;
  localparam int unsigned GainFraction = 16;
  localparam int unsigned GainWidth = GainFraction + 1;
  localparam int unsigned GainSteps = 64;
  localparam int unsigned StepWidth = hm_clog2(GainSteps + 1);
  localparam int unsigned UngatedSteps = 2;
  localparam int unsigned ErrorWidth = 27;
  localparam int unsigned NoiseWidth = ErrorWidth - 1;
  localparam int unsigned GateFraction = 16;
  localparam int unsigned ProductWidth = ErrorWidth + GainWidth + 1;
  localparam int unsigned QuantumBase = 18;
  localparam int unsigned LimitBase = 16;
  localparam int unsigned FilteredWidth = StateWidth - SlopeFraction + 1;
  localparam int unsigned WideWidth = FilteredWidth + 1;
  localparam int unsigned ErrorWideWidth = StateWidth + 2;
  localparam int unsigned MultLatency = 2;

  typedef logic [GainSteps:0][GainWidth-1:0] gain_table_t;

  // Line-fit gains 2(2h+1)/((h+1)(h+2)) and 6/((h+1)(h+2)) in Q1.16, rounded half up
  function automatic gain_table_t gain_table(input bit growth);
    gain_table_t table_value;
    table_value[0] = '0;
    for (int unsigned h = 1; h <= GainSteps; h++) begin
      int unsigned scale;
      int unsigned numerator;
      scale = (h + 1) * (h + 2);
      numerator = (growth ? 6 : 2 * (2 * h + 1)) << GainFraction;
      table_value[h] = GainWidth'((2 * numerator + scale) / (2 * scale));
    end
    return table_value;
  endfunction

  // Noise weights 1/(h-1) in Q1.16, rounded half up
  function automatic gain_table_t noise_weights(input int unsigned first_step);
    gain_table_t table_value;
    table_value = '0;
    for (int unsigned h = first_step; h <= GainSteps; h++) begin
      table_value[h] = GainWidth'(((2 << GainFraction) + h - 1) / (2 * (h - 1)));
    end
    return table_value;
  endfunction

  localparam gain_table_t SlopeGain = gain_table(1'b0);
  localparam gain_table_t GrowthGain = gain_table(1'b1);
  localparam gain_table_t NoiseGain = noise_weights(2);

  // Level scales round(2^16 / (2.5 sqrt(pi/2) sqrt(a_h + 1/4))), a_h the slope gain, h = 64 down to 0
  localparam gain_table_t LevelGain = {
    17'd37558,
    17'd37502,
    17'd37446,
    17'd37387,
    17'd37327,
    17'd37265,
    17'd37202,
    17'd37137,
    17'd37070,
    17'd37001,
    17'd36930,
    17'd36857,
    17'd36781,
    17'd36704,
    17'd36623,
    17'd36541,
    17'd36455,
    17'd36367,
    17'd36276,
    17'd36182,
    17'd36084,
    17'd35983,
    17'd35879,
    17'd35770,
    17'd35658,
    17'd35541,
    17'd35420,
    17'd35293,
    17'd35162,
    17'd35026,
    17'd34883,
    17'd34735,
    17'd34580,
    17'd34418,
    17'd34248,
    17'd34070,
    17'd33884,
    17'd33689,
    17'd33483,
    17'd33267,
    17'd33039,
    17'd32799,
    17'd32545,
    17'd32276,
    17'd31990,
    17'd31687,
    17'd31364,
    17'd31019,
    17'd30650,
    17'd30255,
    17'd29829,
    17'd29371,
    17'd28874,
    17'd28336,
    17'd27748,
    17'd27105,
    17'd26398,
    17'd25617,
    17'd24748,
    17'd23777,
    17'd22687,
    17'd21459,
    17'd20096,
    17'd18708,
    17'd0
  };
  localparam logic [NoiseWidth-1:0] NoiseMax = '1;
  localparam logic signed [ErrorWidth-1:0] ErrorMax = {1'b0, {(ErrorWidth - 1) {1'b1}}};
  localparam logic signed [ErrorWidth-1:0] ErrorMin = {1'b1, {(ErrorWidth - 1) {1'b0}}};
  localparam logic signed [HmTrackSlopeWidth-1:0] SlopeMax = {
    1'b0, {(HmTrackSlopeWidth - 1) {1'b1}}
  };
  localparam logic signed [HmTrackSlopeWidth-1:0] SlopeMin = {
    1'b1, {(HmTrackSlopeWidth - 1) {1'b0}}
  };

  // Hold the context state
  logic signed [CountWidth-1:0] landed_q[Contexts];
  logic signed [CountWidth-1:0] ordered_q[Contexts];
  logic [HmTimeWidth-1:0] time_q[Contexts];
  logic signed [StateWidth-1:0] fit_q[Contexts];
  logic signed [StateWidth-1:0] growth_q[Contexts];
  logic [NoiseWidth-1:0] noise_q[Contexts];
  logic gate_q[Contexts];
  logic [StepWidth-1:0] steps_q[Contexts];

  // Hold the frame in this stage
  logic context_q;
  logic [HmFftLog2Width-1:0] fft_log2_q;
  logic [HmBurstIdWidth-1:0] burst_q;
  logic [HmSymIdxWidth-1:0] symbol_q;

  // Write back filter results and orders
  logic signed [StateWidth-1:0] fit_next;
  logic signed [StateWidth-1:0] fit_new_q;
  logic signed [StateWidth-1:0] growth_next;
  logic [NoiseWidth-1:0] noise_next;
  logic gate_next;
  logic product_valid;
  logic noise_valid;
  logic gate_valid;
  logic update_valid_q;
  logic growth_valid_q;
  logic order_valid;
  logic order_later;

  // Find the shift carried by the frame's window
  logic ctx;
  logic [HmTimeWidth-1:0] time_step;

  assign ctx = frame_i.replay;
  assign time_step = frame_i.first_time - time_q[ctx] - HmTimeWidth'(frame_i.length);

  // Predict the ramp of a frame at its first beat from the state of the context's previous frame
  logic predict_ctx;
  logic signed [StateWidth-1:0] predict_state;
  logic signed [CountWidth-1:0] predict_step;
  logic predict_valid_q;
  logic signed [FilteredWidth-1:0] predict_base_q;
  logic signed [CountWidth-1:0] predict_landed_q;
  logic signed [CountWidth-1:0] predict_step_q;
  logic [HmFftLog2Width-1:0] predict_fft_log2_q;

  assign predict_ctx = predict_replay_i;
  assign predict_state = fit_q[predict_ctx] +
      (growth_q[predict_ctx] >>> (GrowthFraction - SlopeFraction));
  assign predict_step = CountWidth'(predict_time_i - time_q[predict_ctx] - HmTimeWidth'(predict_length_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predict_valid_q <= 1'b0;
    end else begin
      predict_valid_q <= predict_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (predict_valid_i) begin
      predict_base_q <= predict_load_i ? '0 : FilteredWidth'(
          ((StateWidth + 1)'(predict_state) + (StateWidth + 1)'(1 << (SlopeFraction - 1))) >>>
          SlopeFraction);
      predict_landed_q <= predict_load_i ? '0 : landed_q[predict_ctx];
      predict_step_q <= predict_load_i ? '0 : predict_step;
      predict_fft_log2_q <= predict_fft_log2_i;
    end
  end

  logic signed [CountWidth-1:0] predict_count;
  logic signed [WideWidth-1:0] predict_wide;
  logic signed [HmTrackSlopeWidth-1:0] predict_slope_q;

  assign predict_count = predict_landed_q + predict_step_q;
  assign predict_wide = WideWidth'(predict_base_q) +
      (WideWidth'(predict_count) <<< (5'(QuantumBase) - 5'(predict_fft_log2_q)));

  always_ff @(posedge clk_i) begin
    if (predict_valid_q) begin
      if (predict_wide > WideWidth'(SlopeMax)) begin
        predict_slope_q <= SlopeMax;
      end else if (predict_wide < WideWidth'(SlopeMin)) begin
        predict_slope_q <= SlopeMin;
      end else begin
        predict_slope_q <= HmTrackSlopeWidth'(predict_wide);
      end
    end
  end

  assign predict_slope_o = predict_slope_q;

  // Predict the slope and form the error
  logic [4:0] quantum_shift;
  logic signed [WideWidth-1:0] landed_slope;
  logic [SlopeFraction-1:0] predicted_fraction;
  logic signed [StateWidth-1:0] predicted;
  logic signed [ErrorWideWidth-1:0] error_wide;
  logic [StepWidth-1:0] steps_next;
  logic error_valid_q;
  logic signed [ErrorWidth-1:0] error_q;
  logic signed [StateWidth-1:0] predicted_q;
  logic [GainWidth-1:0] slope_gain_q;
  logic [GainWidth-1:0] growth_gain_q;
  logic [GainWidth-1:0] noise_gain_q;
  logic [GainWidth-1:0] level_gain_q;
  logic noise_on_q;
  logic ungated_q;

  assign quantum_shift = 5'(QuantumBase) - 5'(fft_log2_q);
  assign landed_slope = WideWidth'(landed_q[context_q]) <<< quantum_shift;
  assign predicted = fit_q[context_q] + (growth_q[context_q] >>> (GrowthFraction - SlopeFraction));

  // Form e = (sigma_p + sigma_d) 2^8 - p from the low bits of p alone. With sigma_p = (p + 128) >>> 8,
  // sigma_p 2^8 - p = 128 - ((p + 128) mod 2^8), which keeps the wide adders off this path.
  assign predicted_fraction = {!predicted[SlopeFraction-1], predicted[SlopeFraction-2:0]};
  assign error_wide = (ErrorWideWidth'(slope_i) <<< SlopeFraction) +
      ErrorWideWidth'(1 << (SlopeFraction - 1)) - ErrorWideWidth'({1'b0, predicted_fraction});
  assign steps_next = (steps_q[context_q] == StepWidth'(GainSteps)) ? steps_q[context_q] :
      steps_q[context_q] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q      <= '{default: '0};
      ordered_q     <= '{default: '0};
      time_q        <= '{default: '0};
      fit_q         <= '{default: '0};
      growth_q      <= '{default: '0};
      noise_q       <= '{default: '0};
      gate_q        <= '{default: 1'b0};
      steps_q       <= '{default: '0};
      context_q     <= 1'b0;
      fft_log2_q    <= '0;
      burst_q       <= '0;
      symbol_q      <= '0;
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= slope_valid_i;

      // Load or count the window shift, at the common phase
      if (frame_valid_i) begin
        context_q <= ctx;
        fft_log2_q <= frame_i.fft_log2;
        burst_q <= frame_i.burst_id;
        symbol_q <= frame_i.symbol;
        time_q[ctx] <= frame_i.first_time;
        if (frame_i.load) begin
          landed_q[ctx]  <= '0;
          ordered_q[ctx] <= '0;
          fit_q[ctx]     <= '0;
          growth_q[ctx]  <= '0;
          noise_q[ctx]   <= '0;
          gate_q[ctx]    <= 1'b0;
          steps_q[ctx]   <= '0;
        end else begin
          landed_q[ctx] <= landed_q[ctx] + CountWidth'(time_step);
        end
      end

      // Count the frames of the fit
      if (slope_valid_i) begin
        steps_q[context_q] <= steps_next;
      end

      // Write back the filter state
      if (product_valid) begin
        fit_q[context_q] <= fit_next;
      end
      if (growth_valid_q) begin
        growth_q[context_q] <= growth_next;
      end
      if (noise_valid && noise_on_q) begin
        noise_q[context_q] <= noise_next;
      end
      if (gate_valid) begin
        gate_q[context_q] <= gate_next;
      end

      // Count the orders
      if (order_valid) begin
        ordered_q[context_q] <= ordered_q[context_q] + (order_later ? 8'sd1 : -8'sd1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slope_valid_i) begin
      if (error_wide > ErrorWideWidth'(ErrorMax)) begin
        error_q <= ErrorMax;
      end else if (error_wide < ErrorWideWidth'(ErrorMin)) begin
        error_q <= ErrorMin;
      end else begin
        error_q <= ErrorWidth'(error_wide);
      end
      predicted_q   <= predicted;
      slope_gain_q  <= SlopeGain[steps_next];
      growth_gain_q <= GrowthGain[steps_next];
      noise_gain_q  <= NoiseGain[steps_next];
      level_gain_q  <= LevelGain[steps_next];
      noise_on_q    <= steps_next >= StepWidth'(2);
      ungated_q     <= steps_next <= StepWidth'(UngatedSteps);
    end
  end

  // Take the error's distance from the mean absolute error
  logic [ErrorWidth-1:0] error_size;
  logic [NoiseWidth-1:0] spread;
  logic signed [ErrorWidth-1:0] spread_step_q;

  assign error_size = error_q < 0 ? ErrorWidth'(-error_q) : ErrorWidth'(error_q);
  assign spread = error_size > ErrorWidth'(NoiseMax) ? NoiseMax : NoiseWidth'(error_size);

  always_ff @(posedge clk_i) begin
    if (error_valid_q) begin
      spread_step_q <= ErrorWidth'(spread) - ErrorWidth'(noise_q[context_q]);
    end
  end

  // Take the size of the new slope for the gate
  logic [StateWidth-1:0] fit_size;
  logic [NoiseWidth-1:0] fit_clipped_q;

  assign fit_size = fit_new_q < 0 ? StateWidth'(-fit_new_q) : StateWidth'(fit_new_q);

  always_ff @(posedge clk_i) begin
    if (growth_valid_q) begin
      fit_clipped_q <= fit_size > StateWidth'(NoiseMax) ? NoiseMax : NoiseWidth'(fit_size);
    end
  end

  // Share one multiplier in turns: slope gain, growth gain, noise weight, then level scale
  logic signed [ProductWidth-1:0] product;
  logic signed [StateWidth-1:0] predicted_late;
  logic growth_turn_q;
  logic noise_turn_q;
  logic gate_turn_q;
  logic signed [ErrorWidth-1:0] factor;
  logic [GainWidth-1:0] scale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      growth_turn_q <= 1'b0;
      noise_turn_q  <= 1'b0;
      gate_turn_q   <= 1'b0;
    end else begin
      growth_turn_q <= error_valid_q;
      noise_turn_q  <= growth_turn_q;
      gate_turn_q   <= growth_valid_q;
    end
  end

  always_comb begin
    factor = error_q;
    scale  = slope_gain_q;
    if (growth_turn_q) begin
      scale = growth_gain_q;
    end else if (noise_turn_q) begin
      factor = spread_step_q;
      scale  = noise_gain_q;
    end else if (gate_turn_q) begin
      factor = ErrorWidth'(fit_clipped_q);
      scale  = level_gain_q;
    end
  end

  hm_mult #(
      .AWidth(ErrorWidth),
      .BWidth(GainWidth + 1)
  ) u_gain (
      .clk_i(clk_i),
      .a_i  (factor),
      .b_i  ({1'b0, scale}),
      .p_o  (product)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_noise_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (noise_turn_q),
      .q_o   (noise_valid)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_gate_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (gate_turn_q),
      .q_o   (gate_valid)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_product_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (error_valid_q),
      .q_o   (product_valid)
  );

  hm_delay #(
      .Width(StateWidth),
      .Depth(MultLatency)
  ) u_predicted_delay (
      .clk_i(clk_i),
      .d_i  (predicted_q),
      .q_o  (predicted_late)
  );

  // Form the new state
  assign fit_next = predicted_late + StateWidth'(product >>> GainFraction);
  assign growth_next = growth_q[context_q] + StateWidth'(product >>> (GainFraction - SlopeFraction));

  // Open the gate of the next frame while the slope stands out from the noise
  assign noise_next = noise_q[context_q] + NoiseWidth'(product >>> GainFraction);
  assign gate_next = noise_on_q && product >= $signed(
      ProductWidth'({noise_q[context_q], GateFraction'(0)})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      growth_valid_q <= 1'b0;
    end else begin
      update_valid_q <= product_valid;
      growth_valid_q <= product_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid) begin
      fit_new_q <= fit_next;
    end
  end

  // Round the slope, refer it to the window and decide on a shift
  logic signed [FilteredWidth-1:0] filtered;
  logic signed [WideWidth-1:0] ordered_slope;
  logic signed [WideWidth-1:0] lead;
  logic signed [WideWidth-1:0] frame_slope;
  logic signed [WideWidth-1:0] limit;
  logic result_valid_q;
  logic signed [HmTrackSlopeWidth-1:0] result_slope_q;
  logic shift_valid_q;
  shift_t shift_q;

  // Hold the slope at zero while the gate is closed, because a small constant bias of the pilots is no
  // drift. The first frames of a context pass it before the gate can open, to remove the drift since the
  // channel estimate.
  assign filtered = gate_q[context_q] || ungated_q ? FilteredWidth'(
      ((StateWidth + 1)'(fit_new_q) + (StateWidth + 1)'(1 << (SlopeFraction - 1))) >>> SlopeFraction) : '0;
  assign ordered_slope = WideWidth'(ordered_q[context_q]) <<< quantum_shift;
  assign lead = WideWidth'(filtered) + ordered_slope;
  assign frame_slope = WideWidth'(filtered) + landed_slope;
  assign limit = WideWidth'(3) <<< (5'(LimitBase) - 5'(fft_log2_q));
  assign order_valid = update_valid_q && !context_q && (lead <= -limit || lead >= limit);
  assign order_later = lead <= -limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      shift_valid_q  <= 1'b0;
    end else begin
      result_valid_q <= update_valid_q;
      shift_valid_q  <= order_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_slope > WideWidth'(SlopeMax)) begin
      result_slope_q <= SlopeMax;
    end else if (frame_slope < WideWidth'(SlopeMin)) begin
      result_slope_q <= SlopeMin;
    end else begin
      result_slope_q <= HmTrackSlopeWidth'(frame_slope);
    end
    shift_q <= '{
        replay: 1'b0,
        burst_id: burst_q,
        symbol: symbol_q + HmSymIdxWidth'(HmTrackLead),
        later: order_later
    };
  end

  assign result_valid_o = result_valid_q;
  assign result_slope_o = result_slope_q;
  assign shift_valid_o  = shift_valid_q;
  assign shift_o        = shift_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // The slope of a frame arrives before the next frame reaches this stage
  a_one_frame :
  assert property (@(posedge clk_i) disable iff (checks_off)
      frame_valid_i |-> !error_valid_q && !growth_turn_q && !product_valid && !growth_valid_q &&
      !noise_turn_q && !gate_turn_q && !noise_valid && !gate_valid);

  // A well-formed burst moves its window by at most one sample per frame
  a_shift_step :
  assert property (@(posedge clk_i) disable iff (checks_off)
      frame_valid_i && !frame_i.load |->
      time_step == '0 || time_step == HmTimeWidth'(1) || time_step == '1);

  // Mark a frame from its common phase to its last state write
  logic frame_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
    end else if (frame_valid_i) begin
      frame_open_q <= 1'b1;
    end else if (gate_valid) begin
      frame_open_q <= 1'b0;
    end
  end

  // Every state write of the previous frame is done when the next frame predicts its ramp
  a_predict_alone :
  assert property (@(posedge clk_i) disable iff (checks_off)
      predict_valid_i |-> !frame_open_q && !frame_valid_i && !gate_valid);

  a_replay_orders_nothing :
  assert property (@(posedge clk_i) disable iff (checks_off) shift_valid_o |-> !shift_o.replay);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
