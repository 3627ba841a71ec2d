// Fine carrier offset from the training pairs

module hm_fine
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildDefault,
    parameter  type         pair_t      = hm_pair_t,
    parameter  type         result_t    = hm_acq_result_t,
    parameter  type         fine_t      = hm_fine_t,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hm_cfg_slots_t                   cfg_slots_i,
    input  logic          [HmSlotWidth-1:0] fine_slot_i,
    input  logic                            acq_valid_i,
    // Only the lock flag and the coarse offset are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_t                         acq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NumAntennas-1:0] pair_valid_i,
    input  pair_t         [NumAntennas-1:0] pair_i,
    input  logic                            abort_i,
    output logic                            fine_valid_o,
    output fine_t                           fine_o
);

  localparam int unsigned ProductWidth = 2 * HmSampleWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned AngleWidth = 32;
  localparam int unsigned CordicStages = 16;
  localparam int unsigned CordicWidth = SumWidth;
  localparam int unsigned CordicOutWidth = CordicWidth + 2;
  localparam int unsigned OddWidth = HmBinWidth + 2;
  localparam int unsigned KappaProductWidth = HmCoarseWidth + OddWidth;
  localparam int unsigned DropBits = 8;
  localparam int unsigned PhaseWidth = AngleWidth - DropBits;
  // Narrow the weight to the reachable magnitude. The combined product is at
  // most NumAntennas 2^(2 HmSampleWidth - 1) and the CORDIC gain is below 2.
  localparam int unsigned MagnitudeWidth = hm_clog2(NumAntennas) + 2 * HmSampleWidth;
  localparam int unsigned WeightWidth = MagnitudeWidth - DropBits;
  localparam int unsigned ScaledWidth = WeightWidth + 1 + OddWidth;
  localparam int unsigned NumTermWidth = ScaledWidth + PhaseWidth;
  localparam int unsigned DenTermWidth = ScaledWidth + OddWidth;
  // Size the sums for the largest N. The distances 2j+1 of one block add up
  // to N^2/4, so neither sum can wrap.
  localparam int unsigned AccWidth = WeightWidth + PhaseWidth + 2 * (Build.fft_max_log2 - 1);
  localparam int unsigned ProductLatency = 4;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned EpochWidth = 2;
  localparam logic [4:0] ShiftBase = 5'd31;

  typedef enum logic [1:0] {
    FineIdle,
    FineCollect,
    FineDivide
  } fine_state_e;

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    logic last;
    logic [HmBinWidth-1:0] lag;
    logic [AngleWidth-1:0] kappa;
  } lag_info_t;

  fine_state_e state_q;
  logic [EpochWidth-1:0] epoch_q;
  logic signed [HmCoarseWidth-1:0] coarse_q;
  logic [HmFftLog2Width-1:0] fft_log2_q;
  logic start_burst;
  logic pair_valid;
  logic [HmBinWidth-1:0] pair_lag;
  logic pair_last;

  // Combined product
  logic signed [ProductWidth-1:0] product_re[NumAntennas];
  logic signed [ProductWidth-1:0] product_im[NumAntennas];
  logic signed [SumWidth-1:0] sum_re;
  logic signed [SumWidth-1:0] sum_im;
  logic signed [SumWidth-1:0] sum_re_q;
  logic signed [SumWidth-1:0] sum_im_q;
  logic product_valid;
  logic sum_valid_q;
  logic [HmBinWidth-1:0] product_lag;
  logic product_last;

  // Coarse phase per lag
  logic signed [OddWidth-1:0] pair_odd;
  logic signed [KappaProductWidth-1:0] kappa_product;
  logic [AngleWidth-1:0] kappa;
  logic [AngleWidth-1:0] kappa_aligned;
  lag_info_t cordic_in_info;

  // Angle and magnitude
  logic cordic_valid;
  lag_info_t cordic_info;
  logic signed [CordicOutWidth-1:0] magnitude;
  logic signed [CordicOutWidth-1:0] unused_y;
  logic signed [AngleWidth-1:0] angle;

  // Weighted terms
  logic terms_valid_q;
  lag_info_t terms_info_q;
  logic signed [PhaseWidth-1:0] phase_q;
  logic signed [WeightWidth:0] weight_q;
  logic signed [OddWidth-1:0] odd_q;
  logic signed [ScaledWidth-1:0] scaled;
  logic signed [PhaseWidth-1:0] phase_delayed;
  logic signed [OddWidth-1:0] odd_delayed;
  logic signed [NumTermWidth-1:0] num_term;
  logic signed [DenTermWidth-1:0] den_term;
  logic scaled_valid;
  logic term_valid;
  logic [$bits(lag_info_t)-1:0] scaled_info_bits;
  logic [$bits(lag_info_t)-1:0] term_info_bits;
  // Only the epoch and the last flag are used at the sums
  /* verilator lint_off UNUSEDSIGNAL */
  lag_info_t term_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic term_accept;
  logic signed [AccWidth-1:0] num_q;
  logic [AccWidth-1:0] den_q;
  logic sums_done_q;

  // Division
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic signed [HmFreqWidth-1:0] residual;
  logic [HmFreqWidth-1:0] range_limit;
  logic signed [HmFreqWidth-1:0] coarse_word;
  logic fine_valid_q;
  fine_t fine_q;

  assign start_burst = acq_valid_i && acq_i.locked;
  assign pair_valid  = |pair_valid_i;

  // Lag and last of the first valid element
  always_comb begin
    pair_lag  = '0;
    pair_last = 1'b0;
    for (int a = NumAntennas - 1; a >= 0; a--) begin
      if (pair_valid_i[a]) begin
        pair_lag  = pair_i[a].lag;
        pair_last = pair_i[a].last;
      end
    end
  end

  // Burst state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= FineIdle;
      epoch_q    <= '0;
      coarse_q   <= '0;
      fft_log2_q <= HmFftLog2Width'(HmMinFftLog2);
    end else if (abort_i) begin
      state_q <= FineIdle;
      epoch_q <= epoch_q + 1'b1;
    end else if (start_burst) begin
      state_q    <= FineCollect;
      epoch_q    <= epoch_q + 1'b1;
      coarse_q   <= acq_i.coarse_offset;
      fft_log2_q <= cfg_slots_i[fine_slot_i].fft_log2;
    end else begin
      unique case (state_q)
        FineIdle: begin
          state_q <= FineIdle;
        end
        FineCollect: begin
          if (sums_done_q) begin
            state_q <= (den_q == '0) ? FineIdle : FineDivide;
          end
        end
        FineDivide: begin
          if (divide_done) begin
            state_q <= FineIdle;
          end
        end
        default: begin
          state_q <= FineIdle;
        end
      endcase
    end
  end

  // Pair products, summed over antennas
  for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
    logic signed [HmSampleWidth-1:0] right_re;
    logic signed [HmSampleWidth-1:0] right_im;

    assign right_re = pair_valid_i[a] ? pair_i[a].right_re : '0;
    assign right_im = pair_valid_i[a] ? pair_i[a].right_im : '0;

    hm_cmult #(
        .AWidth   (HmSampleWidth),
        .BWidth   (HmSampleWidth),
        .OutWidth (ProductWidth),
        .Shift    (0),
        .Conjugate(1'b1)
    ) u_product (
        .clk_i (clk_i),
        .a_re_i(right_re),
        .a_im_i(right_im),
        .b_re_i(pair_i[a].left_re),
        .b_im_i(pair_i[a].left_im),
        .p_re_o(product_re[a]),
        .p_im_o(product_im[a])
    );
  end

  hm_valid_delay #(
      .Width(1),
      .Depth(ProductLatency)
  ) u_product_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pair_valid && state_q == FineCollect && !abort_i && !start_burst),
      .q_o   (product_valid)
  );

  hm_delay #(
      .Width(HmBinWidth + 1),
      .Depth(ProductLatency)
  ) u_product_lag (
      .clk_i(clk_i),
      .d_i  ({pair_lag, pair_last}),
      .q_o  ({product_lag, product_last})
  );

  always_comb begin
    sum_re = '0;
    sum_im = '0;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      sum_re = sum_re + SumWidth'(product_re[a]);
      sum_im = sum_im + SumWidth'(product_im[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= product_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_re_q <= sum_re;
    sum_im_q <= sum_im;
  end

  // Coarse phase m (2j+1) 2^(31-n), exact modulo one turn
  assign pair_odd = OddWidth'({pair_lag, 1'b1});

  hm_mult #(
      .AWidth(HmCoarseWidth),
      .BWidth(OddWidth)
  ) u_kappa (
      .clk_i(clk_i),
      .a_i  (coarse_q),
      .b_i  (pair_odd),
      .p_o  (kappa_product)
  );

  assign kappa = AngleWidth'(AngleWidth'(kappa_product) << (ShiftBase - 5'(fft_log2_q)));

  hm_delay #(
      .Width(AngleWidth),
      .Depth(ProductLatency + 1 - MultLatency)
  ) u_kappa_delay (
      .clk_i(clk_i),
      .d_i  (kappa),
      .q_o  (kappa_aligned)
  );

  hm_delay #(
      .Width(1),
      .Depth(1)
  ) u_sum_last (
      .clk_i(clk_i),
      .d_i  (product_last),
      .q_o  (cordic_in_info.last)
  );

  hm_delay #(
      .Width(HmBinWidth),
      .Depth(1)
  ) u_sum_lag (
      .clk_i(clk_i),
      .d_i  (product_lag),
      .q_o  (cordic_in_info.lag)
  );

  assign cordic_in_info.epoch = epoch_q;
  assign cordic_in_info.kappa = kappa_aligned;

  // Angle and magnitude of every lag
  hm_cordic #(
      .Width    (CordicWidth),
      .Stages   (CordicStages),
      .Vectoring(1'b1),
      .T        (lag_info_t)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_valid_q),
      .in_user_i  (cordic_in_info),
      .x_i        (sum_re_q),
      .y_i        (sum_im_q),
      .z_i        ('0),
      .out_valid_o(cordic_valid),
      .out_user_o (cordic_info),
      .x_o        (magnitude),
      .y_o        (unused_y),
      .z_o        (angle)
  );

  // Residual phase and weight of the lag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_valid_q <= 1'b0;
    end else begin
      terms_valid_q <= cordic_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    terms_info_q <= cordic_info;
    phase_q      <= PhaseWidth'((angle - AngleWidth'(cordic_info.kappa)) >>> DropBits);
    weight_q     <= {1'b0, magnitude[MagnitudeWidth-1:DropBits]};
    odd_q        <= OddWidth'({cordic_info.lag, 1'b1});
  end

  hm_mult #(
      .AWidth(WeightWidth + 1),
      .BWidth(OddWidth)
  ) u_scaled (
      .clk_i(clk_i),
      .a_i  (weight_q),
      .b_i  (odd_q),
      .p_o  (scaled)
  );

  hm_delay #(
      .Width(PhaseWidth + OddWidth + $bits(lag_info_t)),
      .Depth(MultLatency)
  ) u_scaled_delay (
      .clk_i(clk_i),
      .d_i  ({phase_q, odd_q, terms_info_q}),
      .q_o  ({phase_delayed, odd_delayed, scaled_info_bits})
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_scaled_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (terms_valid_q),
      .q_o   (scaled_valid)
  );

  hm_mult #(
      .AWidth(ScaledWidth),
      .BWidth(PhaseWidth)
  ) u_num_term (
      .clk_i(clk_i),
      .a_i  (scaled),
      .b_i  (phase_delayed),
      .p_o  (num_term)
  );

  hm_mult #(
      .AWidth(ScaledWidth),
      .BWidth(OddWidth)
  ) u_den_term (
      .clk_i(clk_i),
      .a_i  (scaled),
      .b_i  (odd_delayed),
      .p_o  (den_term)
  );

  hm_delay #(
      .Width($bits(lag_info_t)),
      .Depth(MultLatency)
  ) u_term_info (
      .clk_i(clk_i),
      .d_i  (scaled_info_bits),
      .q_o  (term_info_bits)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_term_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (scaled_valid),
      .q_o   (term_valid)
  );

  assign term_info = lag_info_t'(term_info_bits);

  // Terms of an abandoned burst are dropped by their epoch
  assign term_accept = term_valid && state_q == FineCollect && term_info.epoch == epoch_q &&
      !abort_i && !start_burst;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_q       <= '0;
      den_q       <= '0;
      sums_done_q <= 1'b0;
    end else if (start_burst || abort_i) begin
      num_q       <= '0;
      den_q       <= '0;
      sums_done_q <= 1'b0;
    end else begin
      sums_done_q <= term_accept && term_info.last;
      if (term_accept) begin
        num_q <= num_q + AccWidth'(num_term);
        den_q <= den_q + AccWidth'(unsigned'(den_term));
      end
    end
  end

  // One division per burst
  assign divide_start = state_q == FineCollect && sums_done_q && den_q != '0 && !abort_i &&
      !start_burst;

  hm_fine_divider #(
      .Width   (AccWidth),
      .OutWidth(HmFreqWidth),
      .DropBits(DropBits)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i(num_q),
      .divisor_i (den_q),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .quotient_o(residual)
  );

  // Add the coarse word
  assign range_limit = HmFreqWidth'(1) << (ShiftBase - 5'(fft_log2_q));
  assign coarse_word = HmFreqWidth'(HmFreqWidth'(coarse_q) << (ShiftBase - 5'(fft_log2_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_valid_q <= 1'b0;
      fine_q       <= '0;
    end else begin
      fine_valid_q <= 1'b0;
      if (state_q == FineCollect && sums_done_q && den_q == '0 && !abort_i && !start_burst) begin
        fine_valid_q    <= 1'b1;
        fine_q.in_range <= 1'b0;
        fine_q.residual <= '0;
        fine_q.freq     <= coarse_word;
      end else if (state_q == FineDivide && divide_done && !abort_i && !start_burst) begin
        fine_valid_q    <= 1'b1;
        fine_q.in_range <= (residual[HmFreqWidth-1] ? -residual : residual) <= range_limit;
        fine_q.residual <= residual;
        fine_q.freq     <= coarse_word + residual;
      end
    end
  end

  assign fine_valid_o = fine_valid_q;
  assign fine_o       = fine_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_divider_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) divide_start |-> !divide_busy);
  a_pairs_known :
  assert property (@(posedge clk_i) disable iff (checks_off) pair_valid |-> !$isunknown(pair_i));
  // Pairs come one lag per clock in order
  a_lag_order :
  assert property (@(posedge clk_i) disable iff (checks_off || abort_i || start_burst)
      pair_valid && !pair_last && state_q == FineCollect |=> !pair_valid ||
      pair_lag == $past(
      pair_lag
  ) + 1'b1);
  a_weight_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) cordic_valid |->
      magnitude >= 0 && magnitude < (CordicOutWidth'(1) <<< MagnitudeWidth));
  a_estimate_pulse :
  assert property (@(posedge clk_i) disable iff (checks_off) fine_valid_o |=> !fine_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
