// Hypothesis engine over the timing window

module hm_acq_engine
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned PassWidth   = 2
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

  localparam int unsigned Lanes = 4;
  localparam int unsigned MaxPasses = 4;
  localparam int unsigned PreloadDepth = 3;
  localparam int unsigned ComponentWidth = 2 * HmCaptureWidth;
  localparam int unsigned SquareWidth = 2 * HmCaptureWidth;
  localparam int unsigned EnergyWidth = SquareWidth + 2;
  localparam int unsigned AccWidth = 34;
  localparam int unsigned NormWidth = 16;
  localparam int unsigned NormShift = 6;
  localparam int unsigned DataWidth = 16;
  localparam int unsigned WordWidth = 2 * DataWidth;
  localparam int unsigned MaxStages = Build.fft_max_log2 - 1;
  localparam int unsigned StageWidth = 4;
  localparam int unsigned LagWidth = HmBinWidth;
  localparam int unsigned EnergyLatency = 3;
  localparam int unsigned FlushCycles = 15;
  localparam int unsigned LanesCountWidth = HmBinWidth + PassWidth + 1;
  localparam logic [AccWidth-1:0] NormMax = AccWidth'(2 ** NormWidth - 1);

  typedef enum logic [1:0] {
    EngineIdle,
    EngineRun,
    EngineFlush
  } engine_state_e;

  // Read tag, one per side, returned with the data
  typedef struct packed {
    logic valid;
    logic preload;
    logic [1:0] slot;
    logic [LagWidth-1:0] lag;
    logic [PassWidth-1:0] pass;
  } read_tag_t;

  typedef logic [VectorWidth-1:0] vector_t;

  engine_state_e state_q;
  logic [3:0] flush_q;
  logic clear;
  logic [HmTimeWidth-1:0] base_q;
  logic [HmFftLog2Width-1:0] fft_log2_q;
  logic [PassWidth:0] passes_q;
  logic [HmMaxAntennas-1:0] mask_q;
  logic [LagWidth-1:0] half;
  logic [LagWidth-1:0] last_lag;

  // Read scheduler
  logic [1:0] preload_q;
  logic [HmTimeWidth-1:0] right_time_q;
  logic [LagWidth-1:0] right_lag_q;
  logic [PassWidth:0] right_pass_q;
  logic [HmTimeWidth-1:0] left_time_q;
  logic [LagWidth-1:0] left_lag_q;
  logic [PassWidth:0] left_pass_q;
  logic right_read;
  logic left_read;
  read_tag_t right_tag;
  read_tag_t left_tag;
  read_tag_t right_tag_q;
  read_tag_t left_tag_q;
  // Kept whole for the pairing check
  /* verilator lint_off UNUSEDSIGNAL */
  read_tag_t left_tag_hold_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shift registers
  vector_t right_new;
  vector_t left_new;
  vector_t left_hold_q;
  vector_t preload_q_data[PreloadDepth];
  logic [Lanes-1:0][VectorWidth-1:0] right_shift_q;
  logic [Lanes-1:0][VectorWidth-1:0] left_shift_q;
  logic step;
  logic step_valid_q;
  logic [LagWidth-1:0] step_lag_q;

  // Energies
  logic [EnergyWidth-1:0] right_energy;
  logic [EnergyWidth-1:0] left_energy;
  logic [EnergyWidth-1:0] right_energy_q;
  logic [EnergyWidth-1:0] left_energy_q;
  read_tag_t energy_tag;
  logic [$bits(read_tag_t)-2:0] energy_tag_rest;
  read_tag_t energy_tag_q;
  logic energy_valid;
  logic [EnergyWidth-1:0] preload_energy_q[PreloadDepth];
  logic [EnergyWidth-1:0] right_last_q[PreloadDepth];
  logic [EnergyWidth-1:0] left_last_q[PreloadDepth];
  logic [AccWidth-1:0] acc_q;
  logic finish_q;
  logic finish_norm_q;
  logic [PassWidth-1:0] finish_pass_q;
  logic [PassWidth-1:0] norm_pass_q;
  logic [AccWidth-1:0] lane_energy_q[Lanes];
  logic [MaxPasses-1:0][Lanes-1:0][NormWidth-1:0] norm_q;
  logic [MaxPasses-1:0] norm_valid_q;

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

  // Right reads: three preload vectors, then one new vector per step
  assign right_read = state_q == EngineRun && !abort_i && right_pass_q < passes_q;
  assign left_read  = state_q == EngineRun && !abort_i && preload_q >= 2'd2 && left_pass_q < passes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preload_q    <= '0;
      right_time_q <= '0;
      right_lag_q  <= '0;
      right_pass_q <= '0;
      left_time_q  <= '0;
      left_lag_q   <= '0;
      left_pass_q  <= '0;
    end else if (state_q == EngineIdle) begin
      preload_q    <= '0;
      right_time_q <= base_i + (HmTimeWidth'(3) << (fft_log2_i - 1));
      right_lag_q  <= '0;
      right_pass_q <= '0;
      left_time_q  <= base_i + (HmTimeWidth'(3) << (fft_log2_i - 1)) - 1'b1;
      left_lag_q   <= '0;
      left_pass_q  <= '0;
    end else begin
      if (right_read) begin
        if (preload_q != 2'd3) begin
          preload_q    <= preload_q + 1'b1;
          right_time_q <= right_time_q + 1'b1;
        end else if (right_lag_q == last_lag) begin
          right_lag_q  <= '0;
          right_pass_q <= right_pass_q + 1'b1;
          right_time_q <= right_time_q + HmTimeWidth'(5) - HmTimeWidth'(half);
        end else begin
          right_lag_q  <= right_lag_q + 1'b1;
          right_time_q <= right_time_q + 1'b1;
        end
      end
      if (left_read) begin
        if (left_lag_q == last_lag) begin
          left_lag_q  <= '0;
          left_pass_q <= left_pass_q + 1'b1;
          left_time_q <= left_time_q + HmTimeWidth'(half) + HmTimeWidth'(3);
        end else begin
          left_lag_q  <= left_lag_q + 1'b1;
          left_time_q <= left_time_q - 1'b1;
        end
      end
    end
  end

  assign right_tag = '{
          valid: right_read,
          preload: preload_q != 2'd3,
          slot: preload_q,
          lag: right_lag_q,
          pass: right_pass_q[PassWidth-1:0]
      };
  assign left_tag = '{
          valid: left_read,
          preload: 1'b0,
          slot: '0,
          lag: left_lag_q,
          pass: left_pass_q[PassWidth-1:0]
      };

  assign read_a_en_o = right_read;
  assign read_a_time_o = right_time_q;
  assign read_b_en_o = left_read;
  assign read_b_time_o = left_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_tag_q     <= '0;
      left_tag_q      <= '0;
      left_tag_hold_q <= '0;
    end else if (clear) begin
      right_tag_q     <= '0;
      left_tag_q      <= '0;
      left_tag_hold_q <= '0;
    end else begin
      right_tag_q     <= right_tag;
      left_tag_q      <= left_tag;
      left_tag_hold_q <= left_tag_q;
    end
  end

  // Zero the antennas outside the burst's mask
  always_comb begin
    right_new = read_a_data_i;
    left_new  = read_b_data_i;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      if (!mask_q[a]) begin
        right_new[a*ComponentWidth+:ComponentWidth] = '0;
        left_new[a*ComponentWidth+:ComponentWidth]  = '0;
      end
    end
  end

  // Left data waits one clock for its right partner
  always_ff @(posedge clk_i) begin
    left_hold_q <= left_new;
  end

  assign step = right_tag_q.valid && !right_tag_q.preload;

  // Shift the right register down and the left one up
  always_ff @(posedge clk_i) begin
    if (right_tag_q.valid && right_tag_q.preload) begin
      preload_q_data[right_tag_q.slot] <= right_new;
    end
    if (step) begin
      if (right_tag_q.lag == '0) begin
        right_shift_q[0] <= preload_q_data[0];
        right_shift_q[1] <= preload_q_data[1];
        right_shift_q[2] <= preload_q_data[2];
        left_shift_q[1]  <= preload_q_data[0];
        left_shift_q[2]  <= preload_q_data[1];
        left_shift_q[3]  <= preload_q_data[2];
      end else begin
        right_shift_q[0] <= right_shift_q[1];
        right_shift_q[1] <= right_shift_q[2];
        right_shift_q[2] <= right_shift_q[3];
        left_shift_q[1]  <= left_shift_q[0];
        left_shift_q[2]  <= left_shift_q[1];
        left_shift_q[3]  <= left_shift_q[2];
      end
      right_shift_q[3] <= right_new;
      left_shift_q[0]  <= left_hold_q;
      if (right_tag_q.lag >= LagWidth'(1) && right_tag_q.lag <= LagWidth'(PreloadDepth)) begin
        preload_q_data[right_tag_q.lag-1] <= right_new;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_lag_q   <= '0;
    end else begin
      step_valid_q <= step && !clear;
      step_lag_q   <= right_tag_q.lag;
    end
  end

  // Energy of every new vector
  hm_acq_energy #(
      .Build(Build)
  ) u_right_energy (
      .clk_i   (clk_i),
      .vector_i(right_new),
      .energy_o(right_energy)
  );

  hm_acq_energy #(
      .Build(Build)
  ) u_left_energy (
      .clk_i   (clk_i),
      .vector_i(left_hold_q),
      .energy_o(left_energy)
  );

  hm_delay #(
      .Width($bits(read_tag_t) - 1),
      .Depth(EnergyLatency)
  ) u_energy_tag (
      .clk_i(clk_i),
      .d_i  (right_tag_q[$bits(read_tag_t)-2:0]),
      .q_o  (energy_tag_rest)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(EnergyLatency)
  ) u_energy_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (right_tag_q.valid && !clear),
      .q_o   (energy_valid)
  );

  assign energy_tag = read_tag_t'({energy_valid, energy_tag_rest});

  always_ff @(posedge clk_i) begin
    right_energy_q <= right_energy;
    left_energy_q  <= left_energy;
    energy_tag_q   <= energy_tag;
  end

  // Accumulate the energy of every vector a pass touches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= !clear && energy_tag_q.valid && !energy_tag_q.preload &&
          energy_tag_q.lag == last_lag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (energy_tag_q.valid && energy_tag_q.preload) begin
      preload_energy_q[energy_tag_q.slot] <= right_energy_q;
    end
    if (energy_tag_q.valid && !energy_tag_q.preload) begin
      if (energy_tag_q.lag == '0) begin
        acc_q <= AccWidth'(preload_energy_q[0]) + AccWidth'(preload_energy_q[1]) +
            AccWidth'(preload_energy_q[2]) + AccWidth'(right_energy_q) + AccWidth'(left_energy_q);
      end else begin
        acc_q <= acc_q + AccWidth'(right_energy_q) + AccWidth'(left_energy_q);
      end
      if (energy_tag_q.lag >= LagWidth'(1) && energy_tag_q.lag <= LagWidth'(PreloadDepth)) begin
        preload_energy_q[energy_tag_q.lag-1] <= right_energy_q;
      end
      if (energy_tag_q.lag == last_lag - LagWidth'(2)) begin
        right_last_q[0] <= right_energy_q;
        left_last_q[2]  <= left_energy_q;
      end
      if (energy_tag_q.lag == last_lag - LagWidth'(1)) begin
        right_last_q[1] <= right_energy_q;
        left_last_q[1]  <= left_energy_q;
      end
      if (energy_tag_q.lag == last_lag) begin
        right_last_q[2] <= right_energy_q;
        left_last_q[0]  <= left_energy_q;
        finish_pass_q   <= energy_tag_q.pass;
      end
    end
  end

  // Window energy of each lane, then its norm
  always_ff @(posedge clk_i) begin
    if (finish_q) begin
      lane_energy_q[0] <= acc_q - AccWidth'(right_last_q[0]) - AccWidth'(right_last_q[1]) -
          AccWidth'(right_last_q[2]);
      lane_energy_q[1] <= acc_q - AccWidth'(left_last_q[0]) - AccWidth'(right_last_q[1]) -
          AccWidth'(right_last_q[2]);
      lane_energy_q[2] <= acc_q - AccWidth'(left_last_q[0]) - AccWidth'(left_last_q[1]) -
          AccWidth'(right_last_q[2]);
      lane_energy_q[3] <= acc_q - AccWidth'(left_last_q[0]) - AccWidth'(left_last_q[1]) -
          AccWidth'(left_last_q[2]);
      norm_pass_q <= finish_pass_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_norm_q <= 1'b0;
      norm_valid_q  <= '0;
    end else if (clear) begin
      finish_norm_q <= 1'b0;
      norm_valid_q  <= '0;
    end else begin
      finish_norm_q <= finish_q;
      if (finish_norm_q) begin
        norm_valid_q[norm_pass_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_norm_q) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        norm_q[norm_pass_q][i] <=
            NormWidth'(saturate_norm(lane_energy_q[i] >> (5'(fft_log2_q) + 5'(NormShift))));
      end
    end
  end

  function automatic logic [AccWidth-1:0] saturate_norm(input logic [AccWidth-1:0] value);
    return (value > NormMax) ? NormMax : value;
  endfunction

  // Pair products of the four lanes
  hm_acq_lanes #(
      .Build(Build)
  ) u_lanes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fft_log2_i (fft_log2_q),
      .in_valid_i (step_valid_q),
      .in_lag_i   (step_lag_q),
      .right_i    (right_shift_q),
      .left_i     (left_shift_q),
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
      .norm_i      (norm_q),
      .norm_valid_i(norm_valid_q),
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
  // Enable the checks from the first edge after reset. The flag is set up by
  // its declaration because the first evaluation samples the power-up state.
  /* verilator lint_off PROCASSINIT */
  logic checks_on_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // A step has its left partner from the same pass and lag
  a_step_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q || clear) step |->
      left_tag_hold_q.valid && left_tag_hold_q.lag == right_tag_q.lag &&
      left_tag_hold_q.pass == right_tag_q.pass);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) start_i |-> state_q == EngineIdle);
  a_passes_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) start_i |->
      passes_i >= 2 && 32'(passes_i) <= MaxPasses);
  a_flush_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) 32'(flush_q) <= FlushCycles);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
