// Burst detector
module hm_detect
  import hm_pkg::*;
  import hm_detect_pkg::*;
#(
    parameter hm_build_t Build    = HmBuildDefault,
    parameter type       sample_t = hm_sample_t,
    parameter type       cand_t   = hm_candidate_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hm_cfg_slots_t                   cfg_slots_i,
    input  logic          [HmSlotWidth-1:0] active_slot_i,
    input  logic                            det_restart_i,
    input  logic                            smp_valid_i,
    input  sample_t                         smp_i,
    output logic                            cand_valid_o,
    output cand_t                           cand_o,
    output logic                            false_alarm_o,
    output logic                            armed_o
);
  localparam int unsigned NumAnt = Build.num_antennas;
  localparam int unsigned FftMaxLog2 = Build.fft_max_log2;
  localparam int unsigned SumWidth = HmDetSumWidth;

  // Configuration in use
  hm_cfg_t cfg_active;
  hm_det_fields_t fields_active;
  hm_det_fields_t fields_q;
  logic [NumAnt-1:0] mask_q;
  logic geometry_changed;
  logic fields_changed;
  logic restart_request;
  logic restart_pending_q;
  logic refill_pending_q;
  logic vector_open_q;
  logic apply;
  logic refill;

  // Lag products and window sums
  logic next_valid;
  logic [FftMaxLog2-1:0] next_index;
  logic term_valid;
  hm_det_vector_t term;
  logic sums_valid;
  hm_det_sums_t sums;

  // Metric
  logic metric_valid;
  hm_det_tag_t sums_tag;
  hm_det_tag_t metric_tag;
  logic [HmMetricWidth-1:0] metric;
  logic signed [HmDetPeakWidth-1:0] peak;
  logic [HmDetGateWidth-1:0] gate;

  // Request a restart on the port or when the active slot differs from the set in use
  assign cfg_active = cfg_slots_i[active_slot_i];
  assign fields_active = '{
          fft_log2: cfg_active.fft_log2,
          threshold: cfg_active.det_threshold,
          plateau: cfg_active.det_plateau
      };
  assign geometry_changed = (cfg_active.fft_log2 != fields_q.fft_log2) ||
      (cfg_active.ant_mask[NumAnt-1:0] != mask_q);
  assign fields_changed = geometry_changed || (fields_active != fields_q);
  assign restart_request = det_restart_i || fields_changed;

  // Apply a restart at the first sample of the next vector
  // Every later stage sees the restart with that vector, so the vectors still in flight finish
  // under the old set and no stage depends on how the request fell against the vector clocks.
  assign apply = smp_valid_i && !vector_open_q && (restart_pending_q || restart_request);
  assign refill = apply && (refill_pending_q || geometry_changed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_open_q     <= 1'b0;
      restart_pending_q <= 1'b1;
      refill_pending_q  <= 1'b1;
      fields_q          <= '{fft_log2: HmFftLog2Width'(HmMinFftLog2), default: '0};
      mask_q            <= '0;
    end else begin
      if (smp_valid_i) begin
        vector_open_q <= !smp_i.vector_last;
      end
      restart_pending_q <= (restart_pending_q || restart_request) && !apply;
      refill_pending_q  <= (refill_pending_q || geometry_changed) && !apply;
      if (apply) begin
        fields_q <= fields_active;
        mask_q   <= cfg_active.ant_mask[NumAnt-1:0];
      end
    end
  end

  // Reduced samples, raw delay line and per-vector terms
  hm_detect_lag #(
      .Build   (Build),
      .sample_t(sample_t)
  ) u_lag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .smp_valid_i (smp_valid_i),
      .smp_i       (smp_i),
      .restart_i   (apply),
      .refill_i    (refill),
      .fields_i    (fields_q),
      .next_valid_o(next_valid),
      .next_index_o(next_index),
      .term_valid_o(term_valid),
      .term_o      (term)
  );

  // Terms delay line and running sums
  hm_detect_window #(
      .Build(Build)
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .next_valid_i(next_valid),
      .next_index_i(next_index),
      .term_valid_i(term_valid),
      .term_i      (term),
      .sums_valid_o(sums_valid),
      .sums_o      (sums)
  );

  // Normalized metric and peak quantity
  assign sums_tag = '{time_index: sums.time_index, window: sums.window, fields: sums.fields};

  hm_detect_metric #(
      .SumWidth (SumWidth),
      .TermWidth(HmDetTermWidth),
      .tag_t    (hm_det_tag_t)
  ) u_metric (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (sums_valid),
      .tag_i   (sums_tag),
      .p_re_i  (sums.p_re),
      .p_im_i  (sums.p_im),
      .energy_i(sums.energy),
      .c_re_i  (sums.c_re),
      .c_im_i  (sums.c_im),
      .f_i     (sums.f),
      .valid_o (metric_valid),
      .tag_o   (metric_tag),
      .metric_o(metric),
      .peak_o  (peak),
      .gate_o  (gate)
  );

  // Plateau and peak search
  hm_detect_plateau #(
      .cand_t      (cand_t),
      .PeakWidth   (HmDetPeakWidth),
      .GateWidth   (HmDetGateWidth),
      .GateSumWidth(HmDetGateSumWidth)
  ) u_plateau (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (metric_valid),
      .window_i     (metric_tag.window),
      .time_i       (metric_tag.time_index),
      .metric_i     (metric),
      .peak_i       (peak),
      .gate_i       (gate),
      .threshold_i  (metric_tag.fields.threshold),
      .plateau_i    (metric_tag.fields.plateau),
      .fft_log2_i   (metric_tag.fields.fft_log2),
      .cand_valid_o (cand_valid_o),
      .cand_o       (cand_o),
      .false_alarm_o(false_alarm_o),
      .armed_o      (armed_o)
  );

  // Only N, the mask and the detection fields of the active slot are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{cfg_active, smp_i};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Parameter checks
  initial begin
    assert (NumAnt >= 1 && NumAnt <= HmMaxAntennas)
    else $fatal(1, "hm_detect: antenna count out of range");
    assert (FftMaxLog2 <= HmMaxFftLog2)
    else $fatal(1, "hm_detect: FFT size above the package limit");
  end

  // The set in use changes only at the first sample of a vector
  a_fields_at_vector_start :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !apply |=> $stable(
      fields_q
  ) && $stable(
      mask_q
  ));
  a_restart_at_vector_start :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) apply |-> !vector_open_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
