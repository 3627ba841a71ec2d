// Ingress sample conditioning
module hm_ingress_cond
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build      = HmBuildLarge,
    parameter  type         sample_t   = hm_sample_t,
    parameter  int unsigned ClipWidth  = 12,
    parameter  int unsigned PowerWidth = 16,
    localparam int unsigned NumAnt     = Build.num_antennas,
    localparam int unsigned AxisWidth  = 2 * HmAdcWidth
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  hm_cfg_t                                     cfg_active_i,
    input  logic    [       NumAnt-1:0]                 active_mask_i,
    input  logic                                        burst_active_i,
    input  logic                                        burst_start_i,
    input  logic    [    ClipWidth-1:0]                 clip_limit_i,
    input  logic                                        valid_i,
    input  logic                                        last_i,
    input  logic                                        subst_i,
    input  logic    [HmAntIdxWidth-1:0]                 antenna_i,
    input  logic    [  HmTimeWidth-1:0]                 time_i,
    input  logic    [    AxisWidth-1:0]                 data_i,
    output logic                                        smp_valid_o,
    output sample_t                                     smp_o,
    output logic    [       NumAnt-1:0]                 clip_event_o,
    output logic    [       NumAnt-1:0]                 clip_over_o,
    output logic                                        window_end_o,
    output logic    [       NumAnt-1:0]                 window_clean_o,
    output logic    [       NumAnt-1:0][PowerWidth-1:0] power_o
);
  localparam int unsigned DcWidth = 32;
  localparam int unsigned DcFraction = 20;
  localparam int unsigned DcShift = 16;
  localparam int unsigned DcWideWidth = DcWidth + 2;
  localparam int unsigned CorrWidth = HmAdcWidth + 1;
  localparam int unsigned DiffWidth = HmAdcWidth + 2;
  localparam int unsigned SquareWidth = 2 * HmSampleWidth;
  localparam int unsigned EnergyWidth = SquareWidth + 1;
  localparam int unsigned AccWidth = 32;
  localparam int unsigned PowerShift = 15;
  localparam int unsigned WindowLog2 = 8;
  localparam int unsigned PeriodWidth = 12;
  localparam int unsigned SquareLatency = 2;
  localparam logic signed [HmAdcWidth-1:0] AdcMin = {1'b1, {(HmAdcWidth - 1) {1'b0}}};
  localparam logic signed [HmAdcWidth-1:0] AdcMax = {1'b0, {(HmAdcWidth - 1) {1'b1}}};
  localparam logic [ClipWidth-1:0] ClipCountMax = '1;
  localparam int unsigned ScaledWidth = AccWidth - PowerShift;
  localparam logic [ScaledWidth-1:0] PowerMax = ScaledWidth'({PowerWidth{1'b1}});

  typedef logic signed [DcWidth-1:0] dc_t;
  typedef logic signed [HmSampleWidth-1:0] comp_t;

  // DC state per antenna, I and Q
  dc_t [NumAnt-1:0] dc_re_q;
  dc_t [NumAnt-1:0] dc_im_q;

  comp_t x_re;
  comp_t x_im;
  comp_t y_re;
  comp_t y_im;
  dc_t dc_re_next;
  dc_t dc_im_next;
  logic clipped;
  logic window_end;

  // Output sample stage
  logic smp_valid_q;
  sample_t smp_q;
  logic smp_window_end_q;
  logic [NumAnt-1:0] clip_event_q;

  // Clip counts per symbol period
  logic burst_q;
  logic restart;
  logic [PeriodWidth-1:0] period_q;
  logic [PeriodWidth-1:0] period_base;
  logic [PeriodWidth-1:0] period_next;
  logic [PeriodWidth-1:0] period_len;
  logic period_end;
  logic [NumAnt-1:0][ClipWidth-1:0] clip_count_q;
  logic [NumAnt-1:0][ClipWidth-1:0] clip_count_next;
  logic [NumAnt-1:0] clip_over;

  // Antennas with a substituted sample in the window
  logic [NumAnt-1:0] window_subst_q;
  logic [NumAnt-1:0] window_clean_q;
  logic [NumAnt-1:0] sample_onehot;

  // Power meter
  logic signed [SquareWidth-1:0] square_re;
  logic signed [SquareWidth-1:0] square_im;
  logic square_valid;
  logic square_window_end;
  logic [HmAntIdxWidth-1:0] square_antenna;
  logic [EnergyWidth-1:0] energy;
  logic [NumAnt-1:0][AccWidth-1:0] acc_q;
  logic [NumAnt-1:0][AccWidth-1:0] acc_next;
  logic [NumAnt-1:0][ScaledWidth-1:0] acc_scaled;
  logic [NumAnt-1:0][PowerWidth-1:0] power_q;
  logic window_end_q;

  // Remove the rounded DC estimate from one component
  function automatic comp_t dc_remove(input comp_t x, input dc_t dc);
    logic signed [DcWidth:0] rounded;
    logic signed [CorrWidth-1:0] corr;
    logic signed [DiffWidth-1:0] diff;
    rounded = (DcWidth + 1)'(dc) + (DcWidth + 1)'(1 << (DcFraction - 1));
    corr = CorrWidth'(rounded >>> DcFraction);
    diff = DiffWidth'(x) - DiffWidth'(corr);
    if (diff > DiffWidth'(AdcMax)) begin
      return AdcMax;
    end else if (diff < DiffWidth'(AdcMin)) begin
      return AdcMin;
    end
    return comp_t'(diff);
  endfunction

  // Move the DC estimate a 1/65536 step towards the sample
  function automatic dc_t dc_update(input comp_t x, input dc_t dc);
    logic signed [DcWideWidth-1:0] error;
    error = (DcWideWidth'(x) <<< DcFraction) - DcWideWidth'(dc);
    return dc_t'(DcWideWidth'(dc) + (error >>> DcShift));
  endfunction

  assign x_re = comp_t'(data_i[HmAdcWidth-1:0]);
  assign x_im = comp_t'(data_i[AxisWidth-1:HmAdcWidth]);
  assign y_re = dc_remove(x_re, dc_re_q[antenna_i]);
  assign y_im = dc_remove(x_im, dc_im_q[antenna_i]);
  assign dc_re_next = dc_update(x_re, dc_re_q[antenna_i]);
  assign dc_im_next = dc_update(x_im, dc_im_q[antenna_i]);
  assign clipped = !subst_i && ((x_re == AdcMin) || (x_re == AdcMax) ||
      (x_im == AdcMin) || (x_im == AdcMax));
  assign window_end = last_i && (time_i[WindowLog2-1:0] == '1);

  // Track DC outside bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_re_q <= '0;
      dc_im_q <= '0;
    end else if (valid_i && !subst_i && !burst_active_i) begin
      dc_re_q[antenna_i] <= dc_re_next;
      dc_im_q[antenna_i] <= dc_im_next;
    end
  end

  // Register the conditioned sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_valid_q      <= 1'b0;
      smp_window_end_q <= 1'b0;
      clip_event_q     <= '0;
    end else begin
      smp_valid_q      <= valid_i;
      smp_window_end_q <= valid_i && window_end;
      for (int unsigned a = 0; a < NumAnt; a++) begin
        clip_event_q[a] <= valid_i && clipped && (32'(antenna_i) == a);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      smp_q             <= '0;
      smp_q.antenna     <= antenna_i;
      smp_q.time_index  <= time_i;
      smp_q.vector_last <= last_i;
      smp_q.clipped     <= clipped;
      smp_q.substituted <= subst_i;
      smp_q.re          <= subst_i ? '0 : y_re;
      smp_q.im          <= subst_i ? '0 : y_im;
    end
  end

  // Count clipped samples per symbol period
  // A new burst restarts the period with the sample loaded at the same edge, so that sample
  // and every later one count toward the new burst's drops.
  assign restart = burst_start_i || (burst_active_i && !burst_q);
  assign period_len = PeriodWidth'(1 << cfg_active_i.fft_log2) + PeriodWidth'(cfg_active_i.cp_len);
  assign period_base = restart ? '0 : period_q;
  assign period_next = (valid_i && last_i) ? period_base + 1'b1 : period_base;
  assign period_end = (period_next >= period_len);

  always_comb begin
    for (int unsigned a = 0; a < NumAnt; a++) begin
      sample_onehot[a]   = valid_i && (32'(antenna_i) == a);
      clip_count_next[a] = restart ? '0 : clip_count_q[a];
      if (sample_onehot[a] && clipped && (clip_count_next[a] != ClipCountMax)) begin
        clip_count_next[a] = clip_count_next[a] + 1'b1;
      end
      clip_over[a] = active_mask_i[a] && (clip_count_next[a] > clip_limit_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q      <= 1'b0;
      period_q     <= '0;
      clip_count_q <= '0;
    end else begin
      burst_q      <= burst_active_i;
      period_q     <= period_end ? '0 : period_next;
      clip_count_q <= period_end ? '0 : clip_count_next;
    end
  end

  // Note the antennas that had a substituted sample in each window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_subst_q <= '0;
      window_clean_q <= '0;
    end else if (valid_i && window_end) begin
      window_subst_q <= '0;
      window_clean_q <= ~(window_subst_q | (subst_i ? sample_onehot : '0));
    end else if (valid_i && subst_i) begin
      window_subst_q <= window_subst_q | sample_onehot;
    end
  end

  // Square the output sample
  hm_mult #(
      .AWidth(HmSampleWidth),
      .BWidth(HmSampleWidth)
  ) u_square_re (
      .clk_i(clk_i),
      .a_i  (smp_q.re),
      .b_i  (smp_q.re),
      .p_o  (square_re)
  );

  hm_mult #(
      .AWidth(HmSampleWidth),
      .BWidth(HmSampleWidth)
  ) u_square_im (
      .clk_i(clk_i),
      .a_i  (smp_q.im),
      .b_i  (smp_q.im),
      .p_o  (square_im)
  );

  hm_valid_delay #(
      .Width(2),
      .Depth(SquareLatency)
  ) u_square_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({smp_valid_q, smp_window_end_q}),
      .q_o   ({square_valid, square_window_end})
  );

  hm_delay #(
      .Width(HmAntIdxWidth),
      .Depth(SquareLatency)
  ) u_square_antenna (
      .clk_i(clk_i),
      .d_i  (smp_q.antenna),
      .q_o  (square_antenna)
  );

  assign energy = EnergyWidth'(unsigned'(square_re)) + EnergyWidth'(unsigned'(square_im));

  // Accumulate each antenna over the window
  always_comb begin
    for (int unsigned a = 0; a < NumAnt; a++) begin
      acc_next[a] = acc_q[a];
      if (square_valid && (32'(square_antenna) == a)) begin
        acc_next[a] = acc_q[a] + AccWidth'(energy);
      end
      acc_scaled[a] = acc_next[a][AccWidth-1:PowerShift];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      power_q      <= '0;
      window_end_q <= 1'b0;
    end else begin
      window_end_q <= square_valid && square_window_end;
      for (int unsigned a = 0; a < NumAnt; a++) begin
        if (square_valid && square_window_end) begin
          power_q[a] <= (acc_scaled[a] > PowerMax) ? '1 : PowerWidth'(acc_scaled[a]);
          acc_q[a]   <= '0;
        end else begin
          acc_q[a] <= acc_next[a];
        end
      end
    end
  end

  assign smp_valid_o    = smp_valid_q;
  assign smp_o          = smp_q;
  assign clip_event_o   = clip_event_q;
  assign clip_over_o    = clip_over;
  assign window_end_o   = window_end_q;
  assign window_clean_o = window_clean_q;
  assign power_o        = power_q;

  // Only N and the prefix length of the active slot are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^{cfg_active_i, time_i};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  localparam dc_t DcLow = dc_t'(AdcMin) <<< DcFraction;
  localparam dc_t DcHigh = dc_t'(AdcMax) <<< DcFraction;

  // Samples are known and substituted ones are zero
  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) smp_valid_o |-> !$isunknown(
      smp_o
  ));
  a_subst_zero :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      smp_valid_o && smp_o.substituted |-> smp_o.re == '0 && smp_o.im == '0 && !smp_o.clipped);
  a_antenna_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) valid_i |-> 32'(antenna_i) < NumAnt);

  // DC estimate frozen during a burst
  a_dc_frozen :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) burst_active_i |=> $stable(
      dc_re_q
  ) && $stable(
      dc_im_q
  ));

  // DC estimate inside the input range
  for (genvar a = 0; a < NumAnt; a++) begin : g_dc_check
    a_dc_range :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        dc_re_q[a] >= DcLow && dc_re_q[a] <= DcHigh && dc_im_q[a] >= DcLow && dc_im_q[a] <= DcHigh);
  end

  // Symbol period counter inside the period
  a_period_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) $stable(
      period_len
  ) && $past(
      period_q
  ) < period_len |-> period_q < period_len);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
