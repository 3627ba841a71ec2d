// Derotation, averaging and smoothing pass

module hm_chest_smooth
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned AddrWidth = Build.fft_max_log2,
    localparam int unsigned RotWidth = 16,
    localparam int unsigned ScaleWidth = 28,
    localparam int unsigned SumWidth = 2 * (HmChanWidth + 2) + AddrWidth + hm_clog2(NumAntennas) + 1
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 start_i,
    input  logic                                                 abort_i,
    input  logic        [  HmFftLog2Width-1:0]                   fft_log2_i,
    input  logic        [HmHalfWidthWidth-1:0]                   occ_half_i,
    input  logic        [                 2:0]                   smooth_span_i,
    input  logic        [     NumAntennas-1:0]                   use_i,
    input  logic        [     NumAntennas-1:0][  HmExpWidth-1:0] shift_first_i,
    input  logic        [     NumAntennas-1:0][  HmExpWidth-1:0] shift_second_i,
    input  logic signed [        RotWidth-1:0]                   rot_c_i,
    input  logic signed [        RotWidth-1:0]                   rot_s_i,
    input  logic        [      ScaleWidth-1:0]                   scale_i,
    output logic                                                 rd_en_o,
    output logic        [       AddrWidth-1:0]                   rd_addr_o,
    input  hm_chan_t    [     NumAntennas-1:0]                   rd_first_i,
    input  hm_chan_t    [     NumAntennas-1:0]                   rd_second_i,
    output logic                                                 wr_en_o,
    output logic        [       AddrWidth-1:0]                   wr_addr_o,
    output hm_chan_t    [     NumAntennas-1:0]                   wr_data_o,
    output logic                                                 busy_o,
    output logic                                                 done_o,
    output logic                                                 sums_done_o,
    output logic signed [        SumWidth-1:0]                   corr_re_o,
    output logic signed [        SumWidth-1:0]                   corr_im_o,
    output logic signed [        SumWidth-1:0]                   energy_o,
    output logic        [     NumAntennas-1:0][HmNoiseWidth-1:0] noise_o
);

  localparam int unsigned PosWidth = AddrWidth + 1;
  localparam int unsigned MaxHalf = 3;
  localparam int unsigned WindowSize = 2 * MaxHalf + 1;
  localparam int unsigned DerotWidth = HmChanWidth + 1;
  localparam int unsigned SumPartWidth = HmChanWidth + 2;
  localparam int unsigned PairWidth = SumPartWidth + 1;
  localparam int unsigned WindowWidth = SumPartWidth + 3;
  localparam int unsigned PhasorWidth = 16;
  localparam int unsigned TurnPhasorWidth = 17;
  localparam int unsigned RampShiftWidth = 3;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned RampLatency = 5;
  localparam int unsigned RampLead = RampLatency - ReadLatency;
  localparam int unsigned RampPosWidth = 11;
  localparam int unsigned UnrampLatency = 5;
  localparam int unsigned RawCoefWidth = RecipWidth + 1 + PhasorWidth;
  localparam int unsigned CoefShift = 10;
  localparam int unsigned CoefWidth = 21;
  localparam int unsigned CountWidth = 3;
  localparam int unsigned AntIdxWidth = hm_clog2(NumAntennas);
  localparam int unsigned CmultLatency = 4;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned Stages = 13;
  localparam int unsigned Flush = MaxHalf;
  localparam logic signed [RawCoefWidth-1:0] CoefHalf = RawCoefWidth'(1) <<< (CoefShift - 1);

  typedef enum logic [1:0] {
    PassIdle,
    PassRun,
    PassDrain,
    PassScale
  } pass_state_e;

  // Position flags that follow the data down the pipeline
  typedef struct packed {
    logic exists;
    logic occupied;
    logic dc;
    logic [AddrWidth-1:0] bin;
  } tag_t;

  typedef struct packed {
    logic signed [SumPartWidth-1:0] re;
    logic signed [SumPartWidth-1:0] im;
  } part_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] re;
    logic signed [PairWidth-1:0] im;
  } pair_t;

  typedef struct packed {
    logic signed [PhasorWidth-1:0] c;
    logic signed [PhasorWidth-1:0] s;
  } phasor_t;

  typedef struct packed {
    logic exists;
    logic occupied;
    logic [AddrWidth-1:0] bin;
    phasor_t ramp;
    part_t [NumAntennas-1:0] value;
  } entry_t;

  pass_state_e state_q;
  logic [PosWidth-1:0] pos_q;
  logic [PosWidth-1:0] pos_end_q;
  logic [AddrWidth-1:0] half_n_q;
  logic [AddrWidth-1:0] bin_mask_q;
  logic [HmHalfWidthWidth-1:0] occ_half_q;
  logic [1:0] span_half_q;
  logic [RampShiftWidth-1:0] ramp_shift_q;
  logic [NumAntennas-1:0] use_q;
  logic [NumAntennas-1:0][HmExpWidth-1:0] shift_first_q;
  logic [NumAntennas-1:0][HmExpWidth-1:0] shift_second_q;
  logic signed [RotWidth-1:0] rot_c_q;
  logic signed [RotWidth-1:0] rot_s_q;
  logic [ScaleWidth-1:0] scale_q;
  logic [Stages-1:0] valid_q;
  logic running;
  logic scale_done;
  logic position_real;
  logic signed [PosWidth:0] subcarrier;
  logic signed [PosWidth:0] occ_signed;
  tag_t tag_read;

  // Position counter
  assign running = (state_q == PassRun);
  assign position_real = running && (pos_q < {1'b0, bin_mask_q} + 1'b1);
  assign subcarrier = (PosWidth + 1)'(pos_q) - (PosWidth + 1)'(half_n_q);
  assign occ_signed = (PosWidth + 1)'(occ_half_q);

  always_comb begin
    tag_read.exists = position_real;
    tag_read.dc = position_real && (subcarrier == '0);
    tag_read.occupied = position_real && (subcarrier != '0) && (subcarrier <= occ_signed) &&
        (subcarrier >= -occ_signed);
    tag_read.bin = AddrWidth'(subcarrier) & bin_mask_q;
  end

  assign rd_en_o   = position_real;
  assign rd_addr_o = tag_read.bin;

  // Pass control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PassIdle;
      pos_q   <= '0;
    end else if (abort_i) begin
      state_q <= PassIdle;
      pos_q   <= '0;
    end else begin
      case (state_q)
        PassIdle: begin
          if (start_i) begin
            state_q <= PassRun;
            pos_q   <= '0;
          end
        end
        PassRun: begin
          pos_q <= pos_q + 1'b1;
          if (pos_q == pos_end_q) begin
            state_q <= PassDrain;
          end
        end
        PassDrain: begin
          if (valid_q == '0) begin
            state_q <= PassScale;
            pos_q   <= '0;
          end
        end
        PassScale: begin
          pos_q <= pos_q + 1'b1;
          if (scale_done) begin
            state_q <= PassIdle;
          end
        end
        default: state_q <= PassIdle;
      endcase
    end
  end

  // Latch the burst parameters
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == PassIdle) begin
      half_n_q <= AddrWidth'((PosWidth)'(1) << (fft_log2_i - 1'b1));
      bin_mask_q <= AddrWidth'(((PosWidth)'(1) << fft_log2_i) - 1'b1);
      pos_end_q <= PosWidth'((32'(1) << fft_log2_i) + Flush - 1);
      occ_half_q <= occ_half_i;
      span_half_q <= smooth_span_i[2:1];
      ramp_shift_q <= RampShiftWidth'(5'd13 - 5'(fft_log2_i));
      use_q <= use_i;
      shift_first_q <= shift_first_i;
      shift_second_q <= shift_second_i;
      rot_c_q <= rot_c_i;
      rot_s_q <= rot_s_i;
      scale_q <= scale_i;
    end
  end

  // Valid chain, cleared by an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], running};
    end
  end

  // Register the read words, then align to the common exponent
  tag_t tag_q[2];
  hm_chan_t [NumAntennas-1:0] first_word_q;
  hm_chan_t [NumAntennas-1:0] second_word_q;
  hm_chan_t [NumAntennas-1:0] first_aligned;
  hm_chan_t [NumAntennas-1:0] second_aligned;

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_read;
    tag_q[1] <= tag_q[0];
    first_word_q <= rd_first_i;
    second_word_q <= rd_second_i;
  end

  always_comb begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      first_aligned[a].re  = align_value(first_word_q[a].re, shift_first_q[a]);
      first_aligned[a].im  = align_value(first_word_q[a].im, shift_first_q[a]);
      second_aligned[a].re = align_value(second_word_q[a].re, shift_second_q[a]);
      second_aligned[a].im = align_value(second_word_q[a].im, shift_second_q[a]);
    end
  end

  // Derotate CES2
  tag_t tag_derot;
  hm_chan_t [NumAntennas-1:0] first_delayed;
  logic signed [DerotWidth-1:0] derot_re[NumAntennas];
  logic signed [DerotWidth-1:0] derot_im[NumAntennas];

  hm_delay #(
      .Width($bits(tag_t)),
      .Depth(CmultLatency)
  ) u_tag_delay (
      .clk_i(clk_i),
      .d_i  (tag_q[1]),
      .q_o  (tag_derot)
  );

  hm_delay #(
      .Width($bits(first_aligned)),
      .Depth(CmultLatency)
  ) u_first_delay (
      .clk_i(clk_i),
      .d_i  (first_aligned),
      .q_o  (first_delayed)
  );

  for (genvar a = 0; a < NumAntennas; a++) begin : g_derot
    hm_cmult #(
        .AWidth   (HmChanWidth),
        .BWidth   (RotWidth),
        .OutWidth (DerotWidth),
        .Shift    (14),
        .Conjugate(1'b1)
    ) u_cmult (
        .clk_i (clk_i),
        .a_re_i(second_aligned[a].re),
        .a_im_i(second_aligned[a].im),
        .b_re_i(rot_c_q),
        .b_im_i(rot_s_q),
        .p_re_o(derot_re[a]),
        .p_im_o(derot_im[a])
    );
  end

  // Ramp phasor a few positions ahead, so that it meets the read words
  phasor_t ramp_read;
  logic signed [TurnPhasorWidth-1:0] turn_c;
  logic signed [TurnPhasorWidth-1:0] turn_s;
  logic [RampPosWidth-1:0] ramp_position;

  assign ramp_position = RampPosWidth'(pos_q) + RampPosWidth'(RampLead);

  hm_chest_ramp u_ramp (
      .clk_i        (clk_i),
      .position_i   (ramp_position),
      .index_shift_i(ramp_shift_q),
      .flat_i       (span_half_q == '0),
      .rot_c_i      (rot_c_q),
      .rot_s_i      (rot_s_q),
      .ramp_c_o     (ramp_read.c),
      .ramp_s_o     (ramp_read.s),
      .turn_c_o     (turn_c),
      .turn_s_o     (turn_s)
  );

  // Remove the ramp from the sum for smoothing
  phasor_t ramp_sum;
  part_t [NumAntennas-1:0] free_sum;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_unramp
    hm_chest_unramp #(
        .ValueWidth(HmChanWidth),
        .OutWidth  (SumPartWidth)
    ) u_unramp (
        .clk_i      (clk_i),
        .first_re_i (first_aligned[a].re),
        .first_im_i (first_aligned[a].im),
        .second_re_i(second_aligned[a].re),
        .second_im_i(second_aligned[a].im),
        .ramp_c_i   (ramp_read.c),
        .ramp_s_i   (ramp_read.s),
        .turn_c_i   (turn_c),
        .turn_s_i   (turn_s),
        .sum_re_o   (free_sum[a].re),
        .sum_im_o   (free_sum[a].im)
    );
  end

  hm_delay #(
      .Width($bits(phasor_t)),
      .Depth(UnrampLatency)
  ) u_ramp_sum_delay (
      .clk_i(clk_i),
      .d_i  (ramp_read),
      .q_o  (ramp_sum)
  );

  // Sum and difference of the two symbols
  tag_t tag_sum_q;
  part_t [NumAntennas-1:0] sum_q;
  part_t [NumAntennas-1:0] diff_q;

  always_ff @(posedge clk_i) begin
    tag_sum_q <= tag_derot;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      sum_q[a].re  <= SumPartWidth'(first_delayed[a].re) + SumPartWidth'(derot_re[a]);
      sum_q[a].im  <= SumPartWidth'(first_delayed[a].im) + SumPartWidth'(derot_im[a]);
      diff_q[a].re <= SumPartWidth'(first_delayed[a].re) - SumPartWidth'(derot_re[a]);
      diff_q[a].im <= SumPartWidth'(first_delayed[a].im) - SumPartWidth'(derot_im[a]);
    end
  end

  // Coherence sums of adjacent bins
  logic [NumAntennas-1:0][SumPartWidth-1:0] sum_re;
  logic [NumAntennas-1:0][SumPartWidth-1:0] sum_im;
  logic coherence_busy;

  always_comb begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      sum_re[a] = sum_q[a].re;
      sum_im[a] = sum_q[a].im;
    end
  end

  hm_chest_coherence #(
      .Build     (Build),
      .ValueWidth(SumPartWidth)
  ) u_coherence (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i && state_q == PassIdle),
      .abort_i        (abort_i),
      .beat_valid_i   (valid_q[6]),
      .beat_occupied_i(tag_sum_q.occupied),
      .use_i          (use_q),
      .re_i           (sum_re),
      .im_i           (sum_im),
      .busy_o         (coherence_busy),
      .corr_re_o      (corr_re_o),
      .corr_im_o      (corr_im_o),
      .energy_o       (energy_o)
  );

  // The sums are complete when the drain ends
  assign sums_done_o = (state_q == PassDrain) && (valid_q == '0) && !abort_i;

  // Smoothing window, DC never enters it
  entry_t window_q  [WindowSize];
  logic   shifted_q;
  logic   dc_q;
  logic   push;

  assign push = valid_q[6] && !tag_sum_q.dc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q <= 1'b0;
      dc_q <= 1'b0;
    end else begin
      shifted_q <= push;
      dc_q <= valid_q[6] && tag_sum_q.dc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == PassIdle) begin
      for (int unsigned i = 0; i < WindowSize; i++) begin
        window_q[i].exists   <= 1'b0;
        window_q[i].occupied <= 1'b0;
      end
    end else if (push) begin
      window_q[0] <= '{
          exists: tag_sum_q.exists,
          occupied: tag_sum_q.occupied,
          bin: tag_sum_q.bin,
          ramp: ramp_sum,
          value: free_sum
      };
      for (int unsigned i = 1; i < WindowSize; i++) begin
        window_q[i] <= window_q[i-1];
      end
    end
  end

  // Sum the window in two steps
  logic [WindowSize-1:0] counted;
  // The center value is not needed, only its position
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t center;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_pair_q;
  logic occupied_pair_q;
  logic [AddrWidth-1:0] bin_pair_q;
  logic [CountWidth-1:0] count;
  pair_t [NumAntennas-1:0][MaxHalf:0] pair_q;

  always_comb begin
    for (int unsigned i = 0; i < WindowSize; i++) begin
      counted[i] = window_q[i].occupied && (i <= 2 * 32'(span_half_q));
    end
    center = window_q[{1'b0, span_half_q}];
    count  = CountWidth'($countones(counted));
  end

  always_ff @(posedge clk_i) begin
    write_pair_q <= (shifted_q && center.exists) || dc_q;
    occupied_pair_q <= !dc_q && center.occupied;
    bin_pair_q <= dc_q ? '0 : center.bin;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      for (int unsigned p = 0; p <= MaxHalf; p++) begin
        pair_q[a][p].re <= pair_part(counted, p, a, 1'b1);
        pair_q[a][p].im <= pair_part(counted, p, a, 1'b0);
      end
    end
  end

  function automatic logic signed [PairWidth-1:0] pair_part(
      input logic [WindowSize-1:0] mask, input int unsigned pair, input int unsigned antenna,
      input logic real_part);
    logic signed [PairWidth-1:0] total;
    total = '0;
    for (int unsigned i = 2 * pair; i < 2 * pair + 2 && i < WindowSize; i++) begin
      if (mask[i]) begin
        total = total + PairWidth'(real_part ? window_q[i].value[antenna].re :
                                               window_q[i].value[antenna].im);
      end
    end
    return total;
  endfunction

  // Coefficient of the centre bin, R(n) conj(P)
  logic signed [RawCoefWidth-1:0] coef_c_raw;
  logic signed [RawCoefWidth-1:0] coef_s_raw;
  logic signed [CoefWidth-1:0] coef_c;
  logic signed [CoefWidth-1:0] coef_s;
  logic signed [RecipWidth:0] recip;

  assign recip = (RecipWidth + 1)'(smooth_recip(count));

  hm_mult #(
      .AWidth(RecipWidth + 1),
      .BWidth(PhasorWidth)
  ) u_coef_c (
      .clk_i(clk_i),
      .a_i  (recip),
      .b_i  (center.ramp.c),
      .p_o  (coef_c_raw)
  );

  hm_mult #(
      .AWidth(RecipWidth + 1),
      .BWidth(PhasorWidth)
  ) u_coef_s (
      .clk_i(clk_i),
      .a_i  (recip),
      .b_i  (center.ramp.s),
      .p_o  (coef_s_raw)
  );

  assign coef_c = CoefWidth'((coef_c_raw + CoefHalf) >>> CoefShift);
  assign coef_s = CoefWidth'((coef_s_raw + CoefHalf) >>> CoefShift);

  // Window total
  logic write_total_q;
  logic occupied_total_q;
  logic [AddrWidth-1:0] bin_total_q;
  logic signed [WindowWidth-1:0] total_re_q[NumAntennas];
  logic signed [WindowWidth-1:0] total_im_q[NumAntennas];

  always_ff @(posedge clk_i) begin
    write_total_q <= write_pair_q;
    occupied_total_q <= occupied_pair_q;
    bin_total_q <= bin_pair_q;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      total_re_q[a] <= WindowWidth'(pair_q[a][0].re) + WindowWidth'(pair_q[a][1].re) +
          WindowWidth'(pair_q[a][2].re) + WindowWidth'(pair_q[a][3].re);
      total_im_q[a] <= WindowWidth'(pair_q[a][0].im) + WindowWidth'(pair_q[a][1].im) +
          WindowWidth'(pair_q[a][2].im) + WindowWidth'(pair_q[a][3].im);
    end
  end

  // Divide by the count and restore the ramp in one product
  logic signed [HmChanWidth-1:0] restored_re[NumAntennas];
  logic signed [HmChanWidth-1:0] restored_im[NumAntennas];
  logic write_scaled;
  logic occupied_scaled;
  logic [AddrWidth-1:0] bin_scaled;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_restore
    hm_chest_restore #(
        .WindowWidth(WindowWidth),
        .CoefWidth  (CoefWidth)
    ) u_restore (
        .clk_i     (clk_i),
        .total_re_i(total_re_q[a]),
        .total_im_i(total_im_q[a]),
        .coef_c_i  (coef_c),
        .coef_s_i  (coef_s),
        .value_re_o(restored_re[a]),
        .value_im_o(restored_im[a])
    );
  end

  hm_delay #(
      .Width(2 + AddrWidth),
      .Depth(MultLatency)
  ) u_scaled_tag (
      .clk_i(clk_i),
      .d_i  ({write_total_q, occupied_total_q, bin_total_q}),
      .q_o  ({write_scaled, occupied_scaled, bin_scaled})
  );

  logic write_q;
  logic [AddrWidth-1:0] write_bin_q;
  hm_chan_t [NumAntennas-1:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_scaled && valid_q[Stages-2] && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_bin_q <= bin_scaled;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      write_data_q[a].re <= (occupied_scaled && use_q[a]) ? restored_re[a] : '0;
      write_data_q[a].im <= (occupied_scaled && use_q[a]) ? restored_im[a] : '0;
    end
  end

  assign wr_en_o   = write_q;
  assign wr_addr_o = write_bin_q;
  assign wr_data_o = write_data_q;

  // Noise energy and variance
  logic scale_issue;
  logic last_coded;
  logic [NumAntennas-1:0][SumPartWidth-1:0] diff_re;
  logic [NumAntennas-1:0][SumPartWidth-1:0] diff_im;
  logic [NumAntennas-1:0][HmNoiseWidth-1:0] noise_coded;
  logic done_q;

  assign scale_issue = (state_q == PassScale) && (pos_q < PosWidth'(NumAntennas));
  assign scale_done  = (state_q == PassScale) && last_coded;

  always_comb begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      diff_re[a] = diff_q[a].re;
      diff_im[a] = diff_q[a].im;
    end
  end

  hm_chest_noise #(
      .Build       (Build),
      .SumPartWidth(SumPartWidth)
  ) u_noise (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .diff_valid_i   (valid_q[6]),
      .diff_occupied_i(tag_sum_q.occupied),
      .diff_re_i      (diff_re),
      .diff_im_i      (diff_im),
      .scale_issue_i  (scale_issue),
      .scale_antenna_i(AntIdxWidth'(pos_q)),
      .scale_i        (scale_q),
      .last_coded_o   (last_coded),
      .noise_o        (noise_coded)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= scale_done && !abort_i;
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      noise_o[a] = use_q[a] ? noise_coded[a] : '0;
    end
  end

  assign busy_o = (state_q != PassIdle);
  assign done_o = done_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) start_i |-> state_q == PassIdle);
  a_span_legal :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) start_i |-> smooth_span_i[0]);
  a_write_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) wr_en_o |-> (wr_addr_o & ~bin_mask_q)
                   == '0);
  a_read_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) rd_en_o |-> (rd_addr_o & ~bin_mask_q)
                   == '0);
  a_sums_settled :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) sums_done_o |->
                   !coherence_busy);
  a_done_after_scale :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) done_o |-> $past(
      state_q == PassScale
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
