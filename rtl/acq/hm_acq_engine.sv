// Hypothesis engine over the timing window

module hm_acq_engine
  import hm_pkg::*;
  import hm_acq_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned PassWidth   = HmAcqPassWidth
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             abort_i,
    input  logic        [   HmTimeWidth-1:0] base_i,
    input  logic        [HmFftLog2Width-1:0] fft_log2_i,
    input  logic        [       PassWidth:0] passes_i,
    input  logic        [ HmMaxAntennas-1:0] ant_mask_i,
    output logic                             read_a_en_o,
    output logic        [   HmTimeWidth-1:0] read_a_time_o,
    output logic                             read_b_en_o,
    output logic        [   HmTimeWidth-1:0] read_b_time_o,
    input  logic        [   VectorWidth-1:0] read_a_data_i,
    input  logic        [   VectorWidth-1:0] read_b_data_i,
    output logic                             ready_o,
    output logic                             done_o,
    output logic        [   HmTimeWidth-1:0] start_o,
    output logic signed [ HmCoarseWidth-1:0] offset_o,
    output logic        [ HmMetricWidth-1:0] metric_o,
    output logic                             nonzero_o
);

  localparam int unsigned Lanes = HmAcqLanes;
  localparam int unsigned MaxPasses = HmAcqMaxPasses;
  localparam int unsigned NormWidth = HmAcqNormWidth;
  localparam int unsigned DataWidth = 16;
  localparam int unsigned WordWidth = 2 * DataWidth;
  localparam int unsigned MaxStages = Build.fft_max_log2 - 1;
  localparam int unsigned StageWidth = 4;
  localparam int unsigned LagWidth = HmBinWidth;
  localparam int unsigned FlushCycles = 15;
  localparam int unsigned LanesCountWidth = HmBinWidth + PassWidth + 1;

  typedef enum logic [1:0] {
    EngineIdle,
    EngineRun,
    EngineFlush
  } engine_state_e;

  engine_state_e state_q;
  logic [3:0] flush_q;
  logic clear;
  logic [HmTimeWidth-1:0] base_q;
  logic [HmFftLog2Width-1:0] fft_log2_q;
  logic [PassWidth:0] passes_q;
  logic [HmMaxAntennas-1:0] mask_q;
  logic [LagWidth-1:0] half;
  logic [LagWidth-1:0] last_lag;

  // Reads and hypothesis windows
  hm_acq_tag_t right_tag;
  logic [VectorWidth-1:0] right_vector;
  logic [VectorWidth-1:0] left_vector;
  logic step_valid;
  logic [LagWidth-1:0] step_lag;
  logic [Lanes-1:0][VectorWidth-1:0] right_shift;
  logic [Lanes-1:0][VectorWidth-1:0] left_shift;
  logic [MaxPasses-1:0][Lanes-1:0][NormWidth-1:0] norm;
  logic [MaxPasses-1:0] norm_valid;

  // Transform input
  logic lanes_valid;
  logic [2*Lanes-1:0][WordWidth-1:0] lanes_data;
  logic [LanesCountWidth-1:0] lanes_count_q;
  logic [LagWidth-1:0] drain_q;
  logic drain_active_q;
  logic sdf_in_valid;
  logic [2*Lanes-1:0][WordWidth-1:0] sdf_in_data;
  logic sdf_out_valid;
  logic [2*Lanes-1:0][WordWidth-1:0] sdf_out_data;

  // Peak
  logic peak_done;
  logic [PassWidth-1:0] best_pass;
  logic [1:0] best_lane;
  logic [HmBinWidth-1:0] best_bin;
  logic [HmMetricWidth-1:0] peak_metric;
  logic peak_nonzero;
  logic done_q;
  logic [HmTimeWidth-1:0] start_q;
  logic signed [HmCoarseWidth-1:0] offset_q;
  logic [HmMetricWidth-1:0] metric_q;
  logic nonzero_q;

  assign half     = LagWidth'(1) << (fft_log2_q - 1);
  assign last_lag = half - 1'b1;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= EngineIdle;
      flush_q    <= '0;
      base_q     <= '0;
      fft_log2_q <= HmFftLog2Width'(HmMinFftLog2);
      passes_q   <= '0;
      mask_q     <= '0;
    end else begin
      unique case (state_q)
        EngineIdle: begin
          if (start_i) begin
            state_q    <= EngineRun;
            base_q     <= base_i;
            fft_log2_q <= fft_log2_i;
            passes_q   <= passes_i;
            mask_q     <= ant_mask_i;
          end
        end
        EngineRun: begin
          if (abort_i) begin
            state_q <= EngineFlush;
            flush_q <= 4'(FlushCycles);
          end else if (peak_done) begin
            state_q <= EngineIdle;
          end
        end
        EngineFlush: begin
          flush_q <= flush_q - 1'b1;
          if (flush_q == '0) begin
            state_q <= EngineIdle;
          end
        end
        default: begin
          state_q <= EngineIdle;
        end
      endcase
    end
  end

  // Clear the datapath at a start and while in-flight words of an aborted run drain
  assign clear = (state_q == EngineIdle && start_i) || state_q == EngineFlush ||
      (state_q == EngineRun && abort_i);

  // Read the capture ring
  hm_acq_schedule u_schedule (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .idle_i       (state_q == EngineIdle),
      .run_i        (state_q == EngineRun && !abort_i),
      .clear_i      (clear),
      .base_i       (base_i),
      .fft_log2_i   (fft_log2_i),
      .passes_i     (passes_q),
      .half_i       (half),
      .read_a_en_o  (read_a_en_o),
      .read_a_time_o(read_a_time_o),
      .read_b_en_o  (read_b_en_o),
      .read_b_time_o(read_b_time_o),
      .right_tag_o  (right_tag)
  );

  // Shift the vectors past the four lanes
  hm_acq_window #(
      .Build(Build)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .mask_i        (mask_q),
      .right_tag_i   (right_tag),
      .read_a_data_i (read_a_data_i),
      .read_b_data_i (read_b_data_i),
      .right_vector_o(right_vector),
      .left_vector_o (left_vector),
      .step_valid_o  (step_valid),
      .step_lag_o    (step_lag),
      .right_o       (right_shift),
      .left_o        (left_shift)
  );

  // Normalize by the window energy
  hm_acq_norm #(
      .Build(Build)
  ) u_norm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .fft_log2_i    (fft_log2_q),
      .last_lag_i    (last_lag),
      .right_tag_i   (right_tag),
      .right_vector_i(right_vector),
      .left_vector_i (left_vector),
      .norm_o        (norm),
      .norm_valid_o  (norm_valid)
  );

  // Pair products of the four lanes
  hm_acq_lanes #(
      .Build(Build)
  ) u_lanes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fft_log2_i (fft_log2_q),
      .in_valid_i (step_valid),
      .in_lag_i   (step_lag),
      .right_i    (right_shift),
      .left_i     (left_shift),
      .out_valid_o(lanes_valid),
      .out_data_o (lanes_data)
  );

  // Drain the transform with N/2 - 1 zero inputs after the last pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_count_q  <= '0;
      drain_q        <= '0;
      drain_active_q <= 1'b0;
    end else if (clear) begin
      lanes_count_q  <= '0;
      drain_q        <= '0;
      drain_active_q <= 1'b0;
    end else begin
      if (lanes_valid) begin
        lanes_count_q <= lanes_count_q + 1'b1;
        if (lanes_count_q == LanesCountWidth'(LanesCountWidth'(passes_q) * LanesCountWidth'(half) - 1'b1)) begin
          drain_active_q <= 1'b1;
          drain_q        <= last_lag - 1'b1;
        end
      end
      if (drain_active_q) begin
        drain_q <= drain_q - 1'b1;
        if (drain_q == '0) begin
          drain_active_q <= 1'b0;
        end
      end
    end
  end

  assign sdf_in_valid = (lanes_valid || drain_active_q) && !clear;
  assign sdf_in_data  = drain_active_q ? '0 : lanes_data;

  hm_acq_sdf #(
      .MaxStages(MaxStages),
      .Channels (2 * Lanes),
      .DataWidth(DataWidth)
  ) u_sdf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .stages_i   (StageWidth'(fft_log2_q - 1'b1)),
      .in_valid_i (sdf_in_valid),
      .in_data_i  (sdf_in_data),
      .out_valid_o(sdf_out_valid),
      .out_data_o (sdf_out_data)
  );

  hm_acq_peak u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .fft_log2_i  (fft_log2_q),
      .passes_i    (passes_q),
      .in_valid_i  (sdf_out_valid && !clear),
      .in_data_i   (sdf_out_data),
      .norm_i      (norm),
      .norm_valid_i(norm_valid),
      .done_o      (peak_done),
      .best_pass_o (best_pass),
      .best_lane_o (best_lane),
      .best_bin_o  (best_bin),
      .metric_o    (peak_metric),
      .nonzero_o   (peak_nonzero)
  );

  // Result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= peak_done && state_q == EngineRun && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (peak_done) begin
      start_q <= base_q + HmTimeWidth'({best_pass, 2'b00}) + HmTimeWidth'(best_lane);
      offset_q  <= (best_bin >= half) ? HmCoarseWidth'(best_bin) - HmCoarseWidth'({half, 1'b0}) :
          HmCoarseWidth'(best_bin);
      metric_q <= peak_metric;
      nonzero_q <= peak_nonzero;
    end
  end

  assign ready_o   = state_q == EngineIdle;
  assign done_o    = done_q;
  assign start_o   = start_q;
  assign offset_o  = offset_q;
  assign metric_o  = metric_q;
  assign nonzero_o = nonzero_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> state_q == EngineIdle);
  a_passes_range :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |->
      passes_i >= 2 && 32'(passes_i) <= MaxPasses);
  a_flush_range :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'(flush_q) <= FlushCycles);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
