// Acquisition and input ring

module hm_acq
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildDefault,
    parameter  type         sample_t    = hm_sample_t,
    parameter  type         cand_t      = hm_candidate_t,
    parameter  type         result_t    = hm_acq_result_t,
    parameter  type         pair_t      = hm_pair_t,
    parameter  type         req_t       = hm_frame_req_t,
    parameter  type         beat_t      = hm_frame_beat_t,
    parameter  type         desc_t      = hm_desc_t,
    parameter  type         cut_t       = hm_cut_t,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  hm_cfg_slots_t                        cfg_slots_i,
    input  logic          [     HmSlotWidth-1:0] acq_slot_i,
    input  logic          [HmThresholdWidth-1:0] acq_lock_threshold_i,
    input  logic                                 sample_valid_i,
    input  sample_t                              sample_i,
    input  logic                                 cand_valid_i,
    input  cand_t                                cand_i,
    output logic                                 acq_valid_o,
    output result_t                              acq_o,
    output logic                                 acq_busy_o,
    output logic          [     NumAntennas-1:0] pair_valid_o,
    output pair_t         [     NumAntennas-1:0] pair_o,
    output logic                                 fine_abort_o,
    input  logic                                 req_valid_i,
    output logic                                 req_ready_o,
    input  req_t                                 req_i,
    input  logic                                 cut_valid_i,
    input  cut_t                                 cut_i,
    output logic                                 beat_valid_o,
    output beat_t                                beat_o,
    output logic                                 desc_valid_o,
    output desc_t                                desc_o,
    output logic                                 overflow_o,
    output desc_t                                overflow_desc_o,
    output logic          [     HmTimeWidth-1:0] now_time_o,
    output logic                                 now_valid_o
);

  localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth;
  localparam int unsigned ComponentWidth = 2 * HmCaptureWidth;
  localparam int unsigned FillWidth = Build.fft_max_log2 + 2;
  localparam int unsigned PassWidth = 2;

  typedef enum logic [1:0] {
    AcqIdle,
    AcqWait,
    AcqRun,
    AcqPairs
  } acq_state_e;

  acq_state_e state_q;
  logic [HmTimeWidth-1:0] coarse_q;
  logic [HmFftLog2Width-1:0] fft_log2_q;
  logic [HmWindowWidth-1:0] window_q;
  logic [HmMaxAntennas-1:0] mask_q;
  // Only N, the window and the mask of the slot are used here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t cand_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmTimeWidth-1:0] size;
  logic [HmTimeWidth-1:0] half;
  logic [HmTimeWidth-1:0] centre;
  logic [HmTimeWidth-1:0] base;
  logic [HmTimeWidth-1:0] newest;
  logic [HmTimeWidth-1:0] oldest;
  logic [HmTimeWidth-1:0] newest_age;
  logic [HmTimeWidth-1:0] oldest_age;
  logic window_written;
  logic window_kept;

  // Capture ring
  logic read_a_en;
  logic [HmTimeWidth-1:0] read_a_time;
  logic read_b_en;
  logic [HmTimeWidth-1:0] read_b_time;
  logic [VectorWidth-1:0] read_a_data;
  logic [VectorWidth-1:0] read_b_data;
  logic capture_written;
  logic [HmTimeWidth-1:0] capture_time;
  logic [FillWidth-1:0] capture_fill;

  // Engine
  logic engine_start;
  logic engine_abort;
  logic engine_read_a_en;
  logic [HmTimeWidth-1:0] engine_read_a_time;
  logic engine_read_b_en;
  logic [HmTimeWidth-1:0] engine_read_b_time;
  logic engine_ready;
  logic engine_done;
  logic [HmTimeWidth-1:0] engine_start_time;
  logic signed [HmCoarseWidth-1:0] engine_offset;
  logic [HmMetricWidth-1:0] engine_metric;
  logic engine_nonzero;

  // Result and pairs
  logic acq_valid_q;
  result_t acq_q;
  logic report_now;
  logic reject_now;
  logic locked;
  logic [HmTimeWidth-1:0] pair_start_q;
  logic [HmBinWidth-1:0] pair_lag_q;
  logic pair_read;
  logic pair_read_q;
  logic [HmBinWidth-1:0] pair_read_lag_q;
  logic pair_read_last_q;
  logic [NumAntennas-1:0] pair_valid_q;
  pair_t [NumAntennas-1:0] pair_q;
  logic fine_abort_q;

  assign cand_cfg = cfg_slots_i[acq_slot_i];

  // Window of the latched candidate
  assign size = HmTimeWidth'(1) << fft_log2_q;
  assign half = HmTimeWidth'(1) << (fft_log2_q - 1);
  assign centre = size + half;
  assign base = coarse_q - HmTimeWidth'(window_q[HmWindowWidth-1:1]);
  assign newest  = coarse_q + (size << 1) + HmTimeWidth'(window_q[HmWindowWidth-1:1]) - HmTimeWidth'(2);
  assign oldest = coarse_q + size - HmTimeWidth'(window_q[HmWindowWidth-1:1]);
  assign newest_age = capture_time - newest;
  assign oldest_age = capture_time - oldest;
  assign window_written = capture_fill != '0 && !newest_age[HmTimeWidth-1];
  assign window_kept = !oldest_age[HmTimeWidth-1] && HmTimeWidth'(capture_fill) > oldest_age;

  // Sequence one candidate at a time, a new one replaces the old
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= AcqIdle;
      coarse_q   <= '0;
      fft_log2_q <= HmFftLog2Width'(HmMinFftLog2);
      window_q   <= HmWindowWidth'(16);
      mask_q     <= '0;
    end else if (cand_valid_i) begin
      state_q    <= AcqWait;
      coarse_q   <= cand_i.coarse_start;
      fft_log2_q <= cand_cfg.fft_log2;
      window_q   <= cand_cfg.acq_window;
      mask_q     <= cand_cfg.ant_mask;
    end else begin
      unique case (state_q)
        AcqIdle: begin
          state_q <= AcqIdle;
        end
        AcqWait: begin
          if (engine_ready && window_written) begin
            state_q <= window_kept ? AcqRun : AcqIdle;
          end
        end
        AcqRun: begin
          if (engine_done) begin
            state_q <= locked ? AcqPairs : AcqIdle;
          end
        end
        AcqPairs: begin
          if (pair_lag_q == HmBinWidth'(half - 1'b1)) begin
            state_q <= AcqIdle;
          end
        end
        default: begin
          state_q <= AcqIdle;
        end
      endcase
    end
  end

  assign engine_start = !cand_valid_i && state_q == AcqWait && engine_ready && window_written &&
      window_kept;
  assign engine_abort = cand_valid_i && state_q == AcqRun;
  assign reject_now = !cand_valid_i && state_q == AcqWait && engine_ready && window_written &&
      !window_kept;
  assign report_now = !cand_valid_i && state_q == AcqRun && engine_done;
  assign locked = engine_nonzero && window_kept && engine_metric >= acq_lock_threshold_i;

  // Result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_valid_q  <= 1'b0;
      acq_q        <= '0;
      fine_abort_q <= 1'b0;
    end else begin
      acq_valid_q  <= reject_now || report_now;
      fine_abort_q <= cand_valid_i;
      if (reject_now) begin
        acq_q.locked        <= 1'b0;
        acq_q.start         <= coarse_q;
        acq_q.coarse_offset <= '0;
        acq_q.peak_metric   <= '0;
      end else if (report_now) begin
        acq_q.locked        <= locked;
        acq_q.start         <= engine_start_time;
        acq_q.coarse_offset <= engine_offset;
        acq_q.peak_metric   <= engine_metric;
      end
    end
  end

  // Pair reads of the chosen block, one lag per clock
  assign pair_read = !cand_valid_i && state_q == AcqPairs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_start_q     <= '0;
      pair_lag_q       <= '0;
      pair_read_q      <= 1'b0;
      pair_read_lag_q  <= '0;
      pair_read_last_q <= 1'b0;
    end else begin
      pair_read_q      <= pair_read;
      pair_read_lag_q  <= pair_lag_q;
      pair_read_last_q <= pair_lag_q == HmBinWidth'(half - 1'b1);
      if (report_now) begin
        pair_start_q <= engine_start_time;
        pair_lag_q   <= '0;
      end else if (pair_read) begin
        pair_lag_q <= pair_lag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= '0;
    end else begin
      pair_valid_q <= (pair_read_q && !cand_valid_i) ? mask_q[NumAntennas-1:0] : '0;
    end
  end

  for (genvar a = 0; a < NumAntennas; a++) begin : g_pair
    logic signed [HmCaptureWidth-1:0] right_re;
    logic signed [HmCaptureWidth-1:0] right_im;
    logic signed [HmCaptureWidth-1:0] left_re;
    logic signed [HmCaptureWidth-1:0] left_im;

    assign right_re = read_a_data[a*ComponentWidth+HmCaptureWidth+:HmCaptureWidth];
    assign right_im = read_a_data[a*ComponentWidth+:HmCaptureWidth];
    assign left_re  = read_b_data[a*ComponentWidth+HmCaptureWidth+:HmCaptureWidth];
    assign left_im  = read_b_data[a*ComponentWidth+:HmCaptureWidth];

    always_ff @(posedge clk_i) begin
      if (pair_read_q) begin
        pair_q[a].antenna  <= HmAntIdxWidth'(a);
        pair_q[a].lag      <= pair_read_lag_q;
        pair_q[a].last     <= pair_read_last_q;
        pair_q[a].right_re <= HmSampleWidth'(right_re);
        pair_q[a].right_im <= HmSampleWidth'(right_im);
        pair_q[a].left_re  <= HmSampleWidth'(left_re);
        pair_q[a].left_im  <= HmSampleWidth'(left_im);
      end
    end
  end

  // Share the capture ring between the engine and the pair reads
  assign read_a_en = pair_read || engine_read_a_en;
  assign read_a_time = pair_read ? pair_start_q + centre + HmTimeWidth'(pair_lag_q) :
      engine_read_a_time;
  assign read_b_en = pair_read || engine_read_b_en;
  assign read_b_time = pair_read ? pair_start_q + centre - 1'b1 - HmTimeWidth'(pair_lag_q) :
      engine_read_b_time;

  hm_acq_capture #(
      .Build   (Build),
      .sample_t(sample_t)
  ) u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i      (sample_i),
      .read_a_en_i   (read_a_en),
      .read_a_time_i (read_a_time),
      .read_b_en_i   (read_b_en),
      .read_b_time_i (read_b_time),
      .read_a_data_o (read_a_data),
      .read_b_data_o (read_b_data),
      .written_o     (capture_written),
      .now_time_o    (capture_time),
      .fill_o        (capture_fill)
  );

  hm_acq_engine #(
      .Build(Build)
  ) u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (engine_start),
      .abort_i      (engine_abort),
      .base_i       (base),
      .fft_log2_i   (fft_log2_q),
      .passes_i     ((PassWidth + 1)'(window_q >> 2)),
      .ant_mask_i   (mask_q),
      .read_a_en_o  (engine_read_a_en),
      .read_a_time_o(engine_read_a_time),
      .read_b_en_o  (engine_read_b_en),
      .read_b_time_o(engine_read_b_time),
      .read_a_data_i(read_a_data),
      .read_b_data_i(read_b_data),
      .ready_o      (engine_ready),
      .done_o       (engine_done),
      .start_o      (engine_start_time),
      .offset_o     (engine_offset),
      .metric_o     (engine_metric),
      .nonzero_o    (engine_nonzero)
  );

  hm_acq_ring #(
      .Build   (Build),
      .sample_t(sample_t),
      .req_t   (req_t),
      .beat_t  (beat_t),
      .desc_t  (desc_t),
      .cut_t   (cut_t)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sample_valid_i (sample_valid_i),
      .sample_i       (sample_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .cut_valid_i    (cut_valid_i),
      .cut_i          (cut_i),
      .beat_valid_o   (beat_valid_o),
      .beat_o         (beat_o),
      .desc_valid_o   (desc_valid_o),
      .desc_o         (desc_o),
      .overflow_o     (overflow_o),
      .overflow_desc_o(overflow_desc_o),
      .now_time_o     (now_time_o),
      .now_valid_o    (now_valid_o)
  );

  assign acq_valid_o  = acq_valid_q;
  assign acq_o        = acq_q;
  assign acq_busy_o   = state_q != AcqIdle;
  assign pair_valid_o = pair_valid_q;
  assign pair_o       = pair_q;
  assign fine_abort_o = fine_abort_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_cand_known :
  assert property (@(posedge clk_i) disable iff (checks_off) cand_valid_i |-> !$isunknown(
      {cand_i, acq_slot_i}
  ));
  // Checked at the clock edge with current values, because the sampled slot
  // contents are the random power-up state in the first evaluation
  always_ff @(posedge clk_i) begin
    if (!checks_off && cand_valid_i) begin
      a_cand_config :
      assert (cand_cfg.acq_window >= 8 && cand_cfg.acq_window <= 16 &&
              cand_cfg.acq_window[1:0] == 2'b00 && 32'(cand_cfg.fft_log2) >= HmMinFftLog2 &&
              32'(cand_cfg.fft_log2) <= Build.fft_max_log2);
    end
  end
  // Pairs only follow a locked result, one lag per clock
  a_pairs_after_lock :
  assert property (@(posedge clk_i) disable iff (checks_off) acq_valid_o && !acq_o.locked |->
      state_q != AcqPairs);
  a_result_pulse :
  assert property (@(posedge clk_i) disable iff (checks_off) acq_valid_o |=> !acq_valid_o);
  // The pairs never read a vector that has been overwritten
  a_pairs_kept :
  assert property (@(posedge clk_i) disable iff (checks_off) pair_read |-> window_kept);
  a_written_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(capture_written));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
