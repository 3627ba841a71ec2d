// Burst detector
module hm_detect
  import hm_pkg::*;
#(
    parameter hm_build_t Build    = HmBuildLarge,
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
  localparam int unsigned AntWidth = hm_clog2(NumAnt);
  localparam int unsigned FftMaxLog2 = Build.fft_max_log2;
  localparam int unsigned RawAddrWidth = FftMaxLog2 + AntWidth;
  localparam int unsigned RawDepth = 1 << RawAddrWidth;
  localparam int unsigned TermsDepth = 1 << FftMaxLog2;
  localparam int unsigned QWidth = 8;
  localparam int unsigned QShift = 4;
  localparam int unsigned QRoundWidth = HmSampleWidth + 1;
  localparam int unsigned RawWidth = 2 * QWidth;
  localparam int unsigned ProdWidth = 2 * QWidth;
  localparam int unsigned PartWidth = ProdWidth + 1;
  localparam int unsigned TermWidth = 18;
  localparam int unsigned TermsWidth = 3 * TermWidth;
  localparam int unsigned SumWidth = 29;
  localparam int unsigned CountWidth = FftMaxLog2 + 2;
  localparam int unsigned MultLatency = 2;
  localparam logic signed [QWidth-1:0] QMax = QWidth'(127);
  localparam logic signed [QWidth-1:0] QMin = -QWidth'(127);

  typedef logic signed [QWidth-1:0] q_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic [HmFftLog2Width-1:0]   fft_log2;
    logic [HmThresholdWidth-1:0] threshold;
    logic [HmPlateauWidth-1:0]   plateau;
  } fields_t;

  typedef struct packed {
    logic [HmTimeWidth-1:0] time_index;
    logic window;
    fields_t fields;
  } tag_t;

  // Configuration in use
  hm_cfg_t cfg_active;
  fields_t fields_active;
  fields_t fields_q;
  logic [NumAnt-1:0] mask_q;
  logic geometry_changed;
  logic fields_changed;
  logic restart_request;
  logic restart_pending_q;
  logic refill_pending_q;
  logic vector_open_q;
  logic apply;
  logic refill;

  // Raw delay line fill
  logic [CountWidth-1:0] raw_count_q;
  logic [CountWidth-1:0] raw_base;

  // Reduced samples
  logic s1_valid_q;
  logic s1_last_q;
  logic s1_ok;
  logic s1_restart_q;
  logic s1_refill_q;
  logic [AntWidth-1:0] s1_antenna_q;
  logic [HmTimeWidth-1:0] s1_time_q;
  q_t s1_re_q;
  q_t s1_im_q;
  logic [RawAddrWidth-1:0] raw_addr;
  logic [RawWidth-1:0] raw_old;

  logic s2_valid_q;
  logic s2_last_q;
  logic s2_ok_q;
  logic s2_restart_q;
  fields_t s2_fields_q;
  logic [HmTimeWidth-1:0] s2_time_q;
  q_t s2_re_q;
  q_t s2_im_q;
  q_t old_re;
  q_t old_im;

  // Products
  logic signed [ProdWidth-1:0] prod_rr;
  logic signed [ProdWidth-1:0] prod_ii;
  logic signed [ProdWidth-1:0] prod_ir;
  logic signed [ProdWidth-1:0] prod_ri;
  logic signed [ProdWidth-1:0] prod_old_re;
  logic signed [ProdWidth-1:0] prod_old_im;
  logic signed [ProdWidth-1:0] prod_new_re;
  logic signed [ProdWidth-1:0] prod_new_im;
  logic s4_valid;
  logic s4_last;
  logic s4_ok;
  logic s4_restart;
  fields_t s4_fields;
  logic [HmTimeWidth-1:0] s4_time;

  logic s5_valid_q;
  logic s5_last_q;
  logic s5_ok_q;
  logic s5_restart_q;
  fields_t s5_fields_q;
  logic [HmTimeWidth-1:0] s5_time_q;
  term_t s5_c_re_q;
  term_t s5_c_im_q;
  term_t s5_f_q;

  // Vector terms
  logic acc_open_q;
  logic acc_ok_q;
  logic acc_restart_q;
  term_t acc_c_re_q;
  term_t acc_c_im_q;
  term_t acc_f_q;
  term_t vec_c_re;
  term_t vec_c_im;
  term_t vec_f;
  logic vec_ok;
  logic vec_restart;

  logic term_valid_q;
  logic term_ok_q;
  logic term_restart_q;
  fields_t term_fields_q;
  logic [FftMaxLog2-1:0] term_index_mask;
  logic [CountWidth-1:0] term_size;
  logic [HmTimeWidth-1:0] term_time_q;
  term_t term_c_re_q;
  term_t term_c_im_q;
  term_t term_f_q;
  logic term_zero;
  logic [TermsWidth-1:0] term_word;
  logic [TermsWidth-1:0] term_old;
  logic [CountWidth-1:0] win_count_q;
  logic [CountWidth-1:0] win_base;
  logic [CountWidth-1:0] valid_count_q;
  logic [CountWidth-1:0] valid_base;
  logic [CountWidth-1:0] valid_count_next;

  // Running sums
  logic s7_valid_q;
  logic s7_restart_q;
  logic s7_subtract_q;
  logic s7_window_q;
  fields_t s7_fields_q;
  logic [HmTimeWidth-1:0] s7_time_q;
  logic [TermsWidth-1:0] s7_word_q;
  term_t old_c_re;
  term_t old_c_im;
  term_t old_f;
  term_t new_c_re;
  term_t new_c_im;
  term_t new_f;
  logic sums_valid_q;
  logic sums_window_q;
  fields_t sums_fields_q;
  logic [HmTimeWidth-1:0] sums_time_q;
  sum_t p_re_q;
  sum_t p_im_q;
  logic [SumWidth-1:0] energy_q;
  sum_t p_re_base;
  sum_t p_im_base;
  logic [SumWidth-1:0] energy_base;

  // Metric
  logic metric_valid;
  tag_t sums_tag;
  tag_t metric_tag;
  logic [HmMetricWidth-1:0] metric;
  logic [2*SumWidth+2:0] magnitude;

  // Reduce a component to 8 bits, round half up, symmetric clamp
  function automatic q_t reduce(input logic signed [HmSampleWidth-1:0] x);
    logic signed [QRoundWidth-1:0] rounded;
    logic signed [QRoundWidth-1:0] shifted;
    rounded = QRoundWidth'(x) + QRoundWidth'(1 << (QShift - 1));
    shifted = rounded >>> QShift;
    if (shifted > QRoundWidth'(QMax)) begin
      return QMax;
    end else if (shifted < QRoundWidth'(QMin)) begin
      return QMin;
    end
    return q_t'(shifted);
  endfunction

  // Mask and count for one FFT size
  function automatic logic [FftMaxLog2-1:0] size_mask(input logic [HmFftLog2Width-1:0] log2);
    return FftMaxLog2'((1 << log2) - 1);
  endfunction

  function automatic logic [CountWidth-1:0] size_count(input logic [HmFftLog2Width-1:0] log2);
    return CountWidth'(1) << log2;
  endfunction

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

  // Count vectors written since the last refill
  assign raw_base = s1_refill_q ? '0 : raw_count_q;
  assign s1_ok = (raw_base >= size_count(fields_q.fft_log2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_count_q <= '0;
    end else if (s1_valid_q) begin
      raw_count_q <= (s1_last_q && !s1_ok) ? raw_base + 1'b1 : raw_base;
    end
  end

  // Reduce and register the incoming sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= smp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smp_valid_i) begin
      s1_last_q    <= smp_i.vector_last;
      s1_restart_q <= apply;
      s1_refill_q  <= refill;
      s1_antenna_q <= AntWidth'(smp_i.antenna);
      s1_time_q    <= smp_i.time_index;
      s1_re_q      <= reduce(smp_i.re);
      s1_im_q      <= reduce(smp_i.im);
    end
  end

  // Store the sample and fetch the one N vectors older
  assign raw_addr = {s1_time_q[FftMaxLog2-1:0] & size_mask(fields_q.fft_log2), s1_antenna_q};

  hm_ram_1r1w #(
      .Depth(RawDepth),
      .Width(RawWidth)
  ) u_raw (
      .clk_i  (clk_i),
      .wen_i  (s1_valid_q),
      .waddr_i(raw_addr),
      .wdata_i({s1_re_q, s1_im_q}),
      .ren_i  (s1_valid_q),
      .raddr_i(raw_addr),
      .rdata_o(raw_old)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_last_q    <= s1_last_q;
    s2_ok_q      <= s1_ok;
    s2_restart_q <= s1_restart_q;
    s2_fields_q  <= fields_q;
    s2_time_q    <= s1_time_q;
    s2_re_q      <= s1_re_q;
    s2_im_q      <= s1_im_q;
  end

  assign old_re = q_t'(raw_old[RawWidth-1:QWidth]);
  assign old_im = q_t'(raw_old[QWidth-1:0]);

  // Lag product and energies
  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_rr (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (s2_re_q),
      .p_o  (prod_rr)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_ii (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (s2_im_q),
      .p_o  (prod_ii)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_ir (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (s2_re_q),
      .p_o  (prod_ir)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_ri (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (s2_im_q),
      .p_o  (prod_ri)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_old_re (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (old_re),
      .p_o  (prod_old_re)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_old_im (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (old_im),
      .p_o  (prod_old_im)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_new_re (
      .clk_i(clk_i),
      .a_i  (s2_re_q),
      .b_i  (s2_re_q),
      .p_o  (prod_new_re)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_new_im (
      .clk_i(clk_i),
      .a_i  (s2_im_q),
      .b_i  (s2_im_q),
      .p_o  (prod_new_im)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_s4_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (s2_valid_q),
      .q_o   (s4_valid)
  );

  hm_delay #(
      .Width(HmTimeWidth + 3 + $bits(fields_t)),
      .Depth(MultLatency)
  ) u_s4_tag (
      .clk_i(clk_i),
      .d_i  ({s2_time_q, s2_last_q, s2_ok_q, s2_restart_q, s2_fields_q}),
      .q_o  ({s4_time, s4_last, s4_ok, s4_restart, s4_fields})
  );

  // Combine the products of one sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_last_q <= s4_last;
    s5_ok_q <= s4_ok;
    s5_restart_q <= s4_restart;
    s5_fields_q <= s4_fields;
    s5_time_q <= s4_time;
    s5_c_re_q <= TermWidth'(PartWidth'(prod_rr) + PartWidth'(prod_ii));
    s5_c_im_q <= TermWidth'(PartWidth'(prod_ir) - PartWidth'(prod_ri));
    s5_f_q    <= TermWidth'(PartWidth'(prod_old_re) + PartWidth'(prod_old_im)) +
        TermWidth'(PartWidth'(prod_new_re) + PartWidth'(prod_new_im));
  end

  // Sum the antennas of one vector
  assign vec_c_re = (acc_open_q ? acc_c_re_q : '0) + s5_c_re_q;
  assign vec_c_im = (acc_open_q ? acc_c_im_q : '0) + s5_c_im_q;
  assign vec_f = (acc_open_q ? acc_f_q : '0) + s5_f_q;
  assign vec_ok = (acc_open_q ? acc_ok_q : 1'b1) && s5_ok_q;
  assign vec_restart = acc_open_q ? acc_restart_q : s5_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q   <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= s5_valid_q && s5_last_q;
      if (s5_valid_q) begin
        acc_open_q <= !s5_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      acc_c_re_q     <= vec_c_re;
      acc_c_im_q     <= vec_c_im;
      acc_f_q        <= vec_f;
      acc_ok_q       <= vec_ok;
      acc_restart_q  <= vec_restart;
      term_restart_q <= vec_restart;
      term_fields_q  <= s5_fields_q;
      term_time_q    <= s5_time_q;
      term_c_re_q    <= vec_c_re;
      term_c_im_q    <= vec_c_im;
      term_f_q       <= vec_f;
      term_ok_q      <= vec_ok;
    end
  end

  // Zero the terms while the raw line refills
  assign term_zero = !term_ok_q;
  assign term_word = term_zero ? '0 : {term_c_re_q, term_c_im_q, term_f_q};
  assign term_index_mask = size_mask(term_fields_q.fft_log2);
  assign term_size = size_count(term_fields_q.fft_log2);

  // Count window terms since the restart vector
  assign win_base = term_restart_q ? '0 : win_count_q;
  assign valid_base = term_restart_q ? '0 : valid_count_q;
  assign valid_count_next = (!term_zero && valid_base < term_size) ? valid_base + 1'b1 : valid_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_count_q   <= '0;
      valid_count_q <= '0;
    end else if (term_valid_q) begin
      win_count_q   <= (win_base < term_size) ? win_base + 1'b1 : win_base;
      valid_count_q <= valid_count_next;
    end
  end

  // Store the term and fetch the one leaving the window
  hm_ram_1r1w #(
      .Depth(TermsDepth),
      .Width(TermsWidth)
  ) u_terms (
      .clk_i  (clk_i),
      .wen_i  (term_valid_q),
      .waddr_i(term_time_q[FftMaxLog2-1:0] & term_index_mask),
      .wdata_i(term_word),
      .ren_i  (term_valid_q),
      .raddr_i(term_time_q[FftMaxLog2-1:0] & term_index_mask),
      .rdata_o(term_old)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= term_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_restart_q  <= term_restart_q;
    s7_subtract_q <= (win_base >= term_size);
    s7_window_q   <= (valid_count_next >= term_size);
    s7_fields_q   <= term_fields_q;
    s7_time_q     <= term_time_q;
    s7_word_q     <= term_word;
  end

  // Add the new term, subtract the old one
  assign {new_c_re, new_c_im, new_f} = s7_word_q;
  assign {old_c_re, old_c_im, old_f} = s7_subtract_q ? term_old : '0;
  assign p_re_base = s7_restart_q ? '0 : p_re_q;
  assign p_im_base = s7_restart_q ? '0 : p_im_q;
  assign energy_base = s7_restart_q ? '0 : energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q  <= 1'b0;
      sums_window_q <= 1'b0;
      p_re_q        <= '0;
      p_im_q        <= '0;
      energy_q      <= '0;
    end else begin
      sums_valid_q <= s7_valid_q;
      if (s7_valid_q) begin
        sums_window_q <= s7_window_q;
        p_re_q        <= p_re_base + SumWidth'(new_c_re) - SumWidth'(old_c_re);
        p_im_q        <= p_im_base + SumWidth'(new_c_im) - SumWidth'(old_c_im);
        energy_q      <= energy_base + SumWidth'(unsigned'(new_f)) - SumWidth'(unsigned'(old_f));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      sums_time_q   <= s7_time_q;
      sums_fields_q <= s7_fields_q;
    end
  end

  // Normalized metric and correlation magnitude
  assign sums_tag = '{time_index: sums_time_q, window: sums_window_q, fields: sums_fields_q};

  hm_detect_metric #(
      .SumWidth(SumWidth),
      .tag_t   (tag_t)
  ) u_metric (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (sums_valid_q),
      .tag_i      (sums_tag),
      .p_re_i     (p_re_q),
      .p_im_i     (p_im_q),
      .energy_i   (energy_q),
      .valid_o    (metric_valid),
      .tag_o      (metric_tag),
      .metric_o   (metric),
      .magnitude_o(magnitude)
  );

  // Plateau and peak search
  hm_detect_plateau #(
      .cand_t        (cand_t),
      .MagnitudeWidth(2 * SumWidth + 3)
  ) u_plateau (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (metric_valid),
      .window_i     (metric_tag.window),
      .time_i       (metric_tag.time_index),
      .metric_i     (metric),
      .magnitude_i  (magnitude),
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

  // Input samples in range
  a_antenna_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      smp_valid_i |-> 32'(smp_i.antenna) < NumAnt);
  a_input_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) smp_valid_i |-> !$isunknown(
      smp_i
  ));

  // Counters stay inside the window
  a_win_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      term_valid_q |-> win_base <= term_size);
  a_valid_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) valid_count_q <= win_count_q);
  a_raw_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) s1_valid_q |-> raw_base <= size_count(
      fields_q.fft_log2
  ));

  // The set in use changes only at the first sample of a vector
  a_fields_at_vector_start :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !apply |=> $stable(
      fields_q
  ) && $stable(
      mask_q
  ));
  a_restart_at_vector_start :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) apply |-> !vector_open_q);

  // A restart vector never has a valid window
  a_restart_window :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      s7_valid_q && s7_restart_q |-> !s7_window_q);

  // Sums match their terms, so the metric never exceeds one
  logic [SumWidth:0] abs_re;
  logic [SumWidth:0] abs_im;
  assign abs_re = (SumWidth + 1)'(p_re_q[SumWidth-1] ? -p_re_q : p_re_q);
  assign abs_im = (SumWidth + 1)'(p_im_q[SumWidth-1] ? -p_im_q : p_im_q);

  a_correlation_bound :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      sums_valid_q |-> (abs_re << 1) <= (SumWidth + 1)'(energy_q) &&
      (abs_im << 1) <= (SumWidth + 1)'(energy_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
