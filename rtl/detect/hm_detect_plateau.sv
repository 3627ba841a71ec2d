// Detector plateau and peak search
module hm_detect_plateau
  import hm_pkg::*;
#(
    parameter type         cand_t       = hm_candidate_t,
    parameter int unsigned PeakWidth    = 31,
    parameter int unsigned GateWidth    = 37,
    parameter int unsigned GateSumWidth = 48
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               valid_i,
    input  logic                               window_i,
    input  logic        [     HmTimeWidth-1:0] time_i,
    input  logic        [   HmMetricWidth-1:0] metric_i,
    input  logic signed [       PeakWidth-1:0] peak_i,
    input  logic        [       GateWidth-1:0] gate_i,
    input  logic        [HmThresholdWidth-1:0] threshold_i,
    input  logic        [  HmPlateauWidth-1:0] plateau_i,
    input  logic        [  HmFftLog2Width-1:0] fft_log2_i,
    output logic                               cand_valid_o,
    output cand_t                              cand_o,
    output logic                               false_alarm_o,
    output logic                               armed_o
);
  localparam int unsigned HoldMinLog2 = 4;
  localparam int unsigned HoldShift = 4;
  localparam int unsigned HoldMax = 1 << (HmMaxFftLog2 - HoldShift);
  localparam int unsigned HoldWidth = hm_clog2(HoldMax + 1);
  localparam int unsigned RunWidth = HmPlateauWidth + 3;
  localparam int unsigned PlateauUnitLog2 = 2;
  localparam logic [RunWidth-1:0] RunMax = '1;
  localparam logic signed [GateSumWidth-1:0] GateSumMax = {1'b0, {(GateSumWidth - 1) {1'b1}}};
  localparam logic signed [GateSumWidth-1:0] GateSumMin = {1'b1, {(GateSumWidth - 1) {1'b0}}};

  typedef enum logic [1:0] {
    StateIdle   = 2'd0,
    StateAbove  = 2'd1,
    StateRaised = 2'd2
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [RunWidth-1:0] run_q;
  logic [RunWidth-1:0] run_d;
  logic [HoldWidth-1:0] since_q;
  logic [HoldWidth-1:0] since_d;
  logic signed [PeakWidth-1:0] best_q;
  logic signed [PeakWidth-1:0] best_d;
  logic beats_best;
  logic [HmTimeWidth-1:0] peak_time_q;
  logic [HmTimeWidth-1:0] peak_time_d;
  logic [HmMetricWidth-1:0] peak_metric_q;
  logic [HmMetricWidth-1:0] peak_metric_d;
  logic signed [GateSumWidth-1:0] gate_sum_q;
  logic signed [GateSumWidth-1:0] gate_sum_d;
  logic signed [GateSumWidth-1:0] gate_first;
  logic signed [GateSumWidth:0] gate_total;
  logic signed [GateSumWidth-1:0] gate_next;
  logic [HmFftLog2Width-1:0] hold_log2;
  logic [HoldWidth-1:0] hold_len;

  logic [RunWidth-1:0] plateau_len;
  logic above;
  logic arm_level;
  logic raise;
  logic false_alarm;
  logic [HmTimeWidth-1:0] lead;

  logic cand_valid_q;
  cand_t cand_q;
  logic false_alarm_q;
  logic armed_q;

  // Compare against threshold and arm level
  assign plateau_len = RunWidth'(plateau_i) << PlateauUnitLog2;
  assign above = (metric_i >= threshold_i);
  assign arm_level = (metric_i >= (threshold_i >> 1));

  // Hold for max(16, N/16) vectors
  assign hold_log2 = (fft_log2_i > HmFftLog2Width'(HoldMinLog2 + HoldShift)) ?
      fft_log2_i - HmFftLog2Width'(HoldShift) : HmFftLog2Width'(HoldMinLog2);
  assign hold_len = HoldWidth'(1) << hold_log2;

  // Add the gate term to the gate sum, saturated
  assign gate_first = GateSumWidth'(signed'(gate_i));
  assign gate_total = (GateSumWidth + 1)'(gate_sum_q) + (GateSumWidth + 1)'(signed'(gate_i));
  always_comb begin
    if (gate_total[GateSumWidth] != gate_total[GateSumWidth-1]) begin
      gate_next = gate_total[GateSumWidth] ? GateSumMin : GateSumMax;
    end else begin
      gate_next = gate_total[GateSumWidth-1:0];
    end
  end

  // Compare with the peak so far
  assign beats_best = (peak_i > best_q);

  // Step once per vector
  always_comb begin
    state_d = state_q;
    run_d = run_q;
    since_d = since_q;
    gate_sum_d = gate_sum_q;
    best_d = best_q;
    peak_time_d = peak_time_q;
    peak_metric_d = peak_metric_q;
    raise = 1'b0;
    false_alarm = 1'b0;
    if (valid_i) begin
      // Park the search while the window is invalid so that a plateau already under way
      // when the window fills cannot raise a candidate from a truncated peak
      if (!window_i) begin
        state_d = StateRaised;
        run_d   = '0;
      end else begin
        unique case (state_q)
          StateIdle: begin
            if (above) begin
              state_d = StateAbove;
              run_d = RunWidth'(1);
              since_d = '0;
              gate_sum_d = gate_first;
              best_d = peak_i;
              peak_time_d = time_i;
              peak_metric_d = metric_i;
            end
          end
          StateAbove: begin
            if (above) begin
              run_d = (run_q == RunMax) ? run_q : run_q + 1'b1;
              if (beats_best) begin
                since_d = '0;
                gate_sum_d = gate_first;
                best_d = peak_i;
                peak_time_d = time_i;
                peak_metric_d = metric_i;
              end else begin
                since_d = (since_q < hold_len) ? since_q + 1'b1 : since_q;
                gate_sum_d = gate_next;
              end
              if (run_d >= plateau_len && since_d == hold_len && !gate_sum_d[GateSumWidth-1]) begin
                raise   = 1'b1;
                state_d = StateRaised;
              end
            end else if (run_q >= plateau_len) begin
              // Stay above after a dip while the entering pairs still lean along the
              // correlation, because that dip is on the rising side of the triangle. A fall
              // below the arm level ends a plateau that never settled, such as a long tone.
              gate_sum_d = gate_next;
              if (!gate_next[GateSumWidth-1]) begin
                raise   = 1'b1;
                state_d = StateRaised;
              end else if (!arm_level) begin
                state_d = StateIdle;
              end
            end else begin
              false_alarm = 1'b1;
              state_d = StateIdle;
            end
          end
          default: begin
            if (!arm_level) begin
              state_d = StateIdle;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StateIdle;
      run_q         <= '0;
      since_q       <= '0;
      gate_sum_q    <= '0;
      best_q        <= '0;
      peak_time_q   <= '0;
      peak_metric_q <= '0;
    end else begin
      state_q       <= state_d;
      run_q         <= run_d;
      since_q       <= since_d;
      gate_sum_q    <= gate_sum_d;
      best_q        <= best_d;
      peak_time_q   <= peak_time_d;
      peak_metric_q <= peak_metric_d;
    end
  end

  // Coarse start is the start of the window that ends at the peak
  assign lead = (HmTimeWidth'(1) << (fft_log2_i + 1'b1)) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q  <= 1'b0;
      false_alarm_q <= 1'b0;
      armed_q       <= 1'b0;
    end else begin
      cand_valid_q  <= raise;
      false_alarm_q <= false_alarm;
      if (valid_i) begin
        armed_q <= window_i && (arm_level || state_d == StateAbove || raise);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (raise) begin
      cand_q              <= '0;
      cand_q.coarse_start <= peak_time_d - lead;
      cand_q.peak_metric  <= peak_metric_d;
    end
  end

  assign cand_valid_o  = cand_valid_q;
  assign cand_o        = cand_q;
  assign false_alarm_o = false_alarm_q;
  assign armed_o       = armed_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // One candidate per plateau, and never with a false alarm
  a_cand_or_false :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !(cand_valid_o && false_alarm_o));
  a_raise_from_above :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) raise |-> state_q == StateAbove);
  a_raised_waits :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      state_q == StateRaised && !(valid_i && (!window_i || !arm_level))
      |=> state_q == StateRaised);
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) state_q != 2'd3);
  a_hold_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) since_q <= HoldWidth'(HoldMax));

  // A candidate never comes while the entering pairs lean along the correlation
  a_raise_settled :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      raise |-> !gate_sum_d[GateSumWidth-1]);
  a_raise_held :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      raise && above |-> since_d == hold_len);

  // The peak holds the largest peak quantity of the plateau
  a_peak_largest :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      valid_i && window_i && state_q == StateAbove && above |-> best_d >= peak_i);

  a_armed_with_cand :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) cand_valid_o |-> armed_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
