// Channel estimator

module hm_chest
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         bin_t       = hm_bin_t,
    parameter  type         desc_t      = hm_desc_t,
    parameter  type         cut_t       = hm_cut_t,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned NumBanks    = 2
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  hm_cfg_slots_t                                                         cfg_slots_i,
    input  logic                                                                  bin_valid_i,
    input  bin_t                                                                  bin_i,
    input  logic                                                                  desc_valid_i,
    input  desc_t                                                                 desc_i,
    input  logic                                                                  cut_valid_i,
    // Only the identity and none_valid of a cut matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cut_t                                                                  cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   NumBanks-1:0]                                       bank_release_i,
    output logic                                                                  bank_free_o,
    output logic          [   NumBanks-1:0]                                       bank_valid_o,
    output logic          [   NumBanks-1:0]                                       bank_ready_o,
    output logic          [   NumBanks-1:0][HmBurstIdWidth-1:0]                   bank_burst_o,
    output logic          [   NumBanks-1:0]                                       bank_replay_o,
    output logic          [   NumBanks-1:0][   NumAntennas-1:0][  HmExpWidth-1:0] bank_exp_o,
    output logic          [   NumBanks-1:0][   NumAntennas-1:0][HmNoiseWidth-1:0] noise_var_o,
    input  logic                                                                  ch_rd_valid_i,
    input  logic                                                                  ch_rd_bank_i,
    // Bins above the build's largest FFT size are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [ HmBinWidth-1:0]                                       ch_rd_bin_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hm_chan_t      [NumAntennas-1:0]                                       ch_rd_data_o,
    output logic                                                                  error_o
);

  localparam int unsigned ReadLatency = 2;
  localparam int unsigned Depth = 2 ** Build.fft_max_log2;
  localparam int unsigned AddrWidth = Build.fft_max_log2;
  localparam int unsigned BankWidth = 1;
  localparam int unsigned AntIdxWidth = hm_clog2(NumAntennas);
  localparam int unsigned WordWidth = $bits(hm_chan_t);
  localparam int unsigned ValueWidth = HmBinDataWidth + 1;
  localparam int unsigned CorrWidth = 2 * HmChanWidth + 1;
  localparam int unsigned SumWidth = 46;
  localparam int unsigned RotWidth = 16;
  localparam int unsigned RotStages = 16;
  localparam int unsigned ScaleWidth = 28;
  localparam int unsigned DivWidth = 32;
  localparam int unsigned CountWidth = hm_clog2(NumAntennas + 1);
  localparam int unsigned CmultLatency = 4;
  localparam logic signed [ValueWidth-3:0] StoreMax = (ValueWidth - 2)'(2 ** (HmChanWidth - 1) - 1);
  localparam logic signed [ValueWidth-3:0] StoreMin = -(ValueWidth - 2)'(2 ** (HmChanWidth - 1));

  typedef enum logic [2:0] {
    BankFree,
    BankCes1,
    BankWait2,
    BankCes2,
    BankRotate,
    BankQueued,
    BankSmooth,
    BankReady
  } bank_state_e;

  // Beat after the least-squares sign flip and storage rounding
  typedef struct packed {
    logic first;
    logic last;
    logic second;
    logic [BankWidth-1:0] bank;
    logic [AntIdxWidth-1:0] antenna;
    logic [AddrWidth-1:0] bin;
    logic occupied;
    hm_chan_t value;
  } stored_t;

  // Correlation step of CES2
  typedef struct packed {
    logic first;
    logic last;
    logic counted;
    logic [BankWidth-1:0] bank;
  } corr_tag_t;

  // Bank registers
  bank_state_e state_q[NumBanks];
  logic [NumBanks-1:0][HmBurstIdWidth-1:0] burst_q;
  logic [NumBanks-1:0] replay_q;
  logic [HmSlotWidth-1:0] slot_q[NumBanks];
  logic [NumAntennas-1:0] use_first_q[NumBanks];
  logic [NumAntennas-1:0] use_q[NumBanks];
  logic [NumAntennas-1:0][HmExpWidth-1:0] exp_first_q[NumBanks];
  logic [NumAntennas-1:0][HmExpWidth-1:0] exp_second_q[NumBanks];
  logic [NumAntennas-1:0][HmExpWidth-1:0] exp_common[NumBanks];
  logic signed [RotWidth-1:0] rot_c_q[NumBanks];
  logic signed [RotWidth-1:0] rot_s_q[NumBanks];
  logic [ScaleWidth-1:0] scale_q[NumBanks];
  logic [NumAntennas-1:0][HmNoiseWidth-1:0] noise_q[NumBanks];

  // Input stage
  logic beat_valid_q;
  bin_t beat_q;
  logic desc_valid_q;
  // Timing, frequency and flags of the descriptor are not used
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      desc_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= bin_valid_i;
      desc_valid_q <= desc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= bin_i;
    desc_q <= desc_i;
  end

  // Cuts that leave no valid symbol, one per context
  logic [1:0] cut_seen_q;
  logic [1:0][HmBurstIdWidth-1:0] cut_burst_q;
  logic frame_start;
  logic frame_cut;
  logic frame_first_kind;
  logic frame_second_kind;

  assign frame_start = beat_valid_q && beat_q.first;
  assign frame_first_kind = desc_q.kind == HmFrameCes1;
  assign frame_second_kind = desc_q.kind == HmFrameCes2;
  assign frame_cut = cut_seen_q[desc_q.replay] && (cut_burst_q[desc_q.replay] == desc_q.burst_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q  <= '0;
      cut_burst_q <= '0;
    end else begin
      if (frame_start && frame_first_kind && !frame_cut) begin
        cut_seen_q[desc_q.replay] <= 1'b0;
      end
      if (cut_valid_i && cut_i.none_valid) begin
        cut_seen_q[cut_i.replay]  <= 1'b1;
        cut_burst_q[cut_i.replay] <= cut_i.burst_id;
      end
    end
  end

  // Bank for a new frame
  logic free_found;
  logic [BankWidth-1:0] free_bank;
  logic wait_found;
  logic [BankWidth-1:0] wait_bank;

  always_comb begin
    free_found = 1'b0;
    free_bank  = '0;
    wait_found = 1'b0;
    wait_bank  = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (state_q[b] == BankFree) begin
        free_found = 1'b1;
        free_bank  = BankWidth'(b);
      end
      if (state_q[b] == BankWait2 && burst_q[b] == desc_q.burst_id &&
          replay_q[b] == desc_q.replay) begin
        wait_found = 1'b1;
        wait_bank  = BankWidth'(b);
      end
    end
  end

  logic take_first;
  logic take_second;
  logic frame_error;

  assign take_first = frame_start && frame_first_kind && !frame_cut && free_found;
  assign take_second = frame_start && frame_second_kind && !frame_cut && wait_found;
  assign frame_error = frame_start && !frame_cut &&
      ((frame_first_kind && !free_found) || (frame_second_kind && !wait_found));

  // Capture context of the frame in flight
  logic capture_q;
  logic capture_second_q;
  logic [BankWidth-1:0] capture_bank_q;
  logic [HmSlotWidth-1:0] capture_slot_q;
  logic capture;
  logic capture_second;
  logic [BankWidth-1:0] capture_bank;
  logic [HmSlotWidth-1:0] capture_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q        <= 1'b0;
      capture_second_q <= 1'b0;
      capture_bank_q   <= '0;
      capture_slot_q   <= '0;
    end else if (beat_valid_q) begin
      capture_q        <= capture && !beat_q.last;
      capture_second_q <= capture_second;
      capture_bank_q   <= capture_bank;
      capture_slot_q   <= capture_slot;
    end
  end

  always_comb begin
    if (frame_start) begin
      capture        = take_first || take_second;
      capture_second = take_second;
      capture_bank   = take_first ? free_bank : wait_bank;
      capture_slot   = desc_q.slot;
    end else begin
      capture        = capture_q && beat_valid_q &&
          (state_q[capture_bank_q] == (capture_second_q ? BankCes2 : BankCes1));
      capture_second = capture_second_q;
      capture_bank = capture_bank_q;
      capture_slot = capture_slot_q;
    end
  end

  // Occupied band and CES value of the beat
  // Each consumer reads its own fields of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t beat_cfg;
  hm_cfg_t pass_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AddrWidth:0] fft_size;
  logic [AddrWidth:0] beat_bin;
  logic [AddrWidth:0] occ_half;
  logic beat_occupied;
  logic [HmBinWidth-1:0] ces_index;
  logic ces_negative;
  logic signed [ValueWidth-1:0] flipped_re;
  logic signed [ValueWidth-1:0] flipped_im;
  stored_t stored;

  assign beat_cfg = cfg_slots_i[capture_slot];
  assign fft_size = (AddrWidth + 1)'(1) << beat_cfg.fft_log2;
  assign beat_bin = (AddrWidth + 1)'(beat_q.bin);
  assign occ_half = (AddrWidth + 1)'(beat_cfg.occ_half);
  assign beat_occupied = (beat_bin >= 1 && beat_bin <= occ_half) ||
      (beat_bin >= fft_size - occ_half && beat_bin < fft_size);
  assign ces_index = (beat_bin >= (fft_size >> 1)) ?
      HmBinWidth'(beat_bin - fft_size + occ_half) : HmBinWidth'(beat_bin + occ_half - 1'b1);
  assign ces_negative = seq_bit(ces_index);
  assign flipped_re = ces_negative ? -ValueWidth'(beat_q.re) : ValueWidth'(beat_q.re);
  assign flipped_im = ces_negative ? -ValueWidth'(beat_q.im) : ValueWidth'(beat_q.im);

  always_comb begin
    stored.first = beat_q.first;
    stored.last = beat_q.last;
    stored.second = capture_second;
    stored.bank = capture_bank;
    stored.antenna = AntIdxWidth'(beat_q.antenna);
    stored.bin = AddrWidth'(beat_q.bin);
    stored.occupied = beat_occupied;
    stored.value.re = store_round(flipped_re);
    stored.value.im = store_round(flipped_im);
  end

  function automatic logic signed [HmChanWidth-1:0] store_round(
      input logic signed [ValueWidth-1:0] value);
    logic signed [ValueWidth-3:0] shifted;
    shifted = (ValueWidth - 2)'((value + ValueWidth'(2)) >>> 2);
    if (shifted > StoreMax) begin
      return HmChanWidth'(StoreMax);
    end else if (shifted < StoreMin) begin
      return HmChanWidth'(StoreMin);
    end
    return HmChanWidth'(shifted);
  endfunction

  // Store stage, RAM writes and the CES1 read of CES2
  logic stored_valid_q;
  stored_t stored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_valid_q <= 1'b0;
    end else begin
      stored_valid_q <= capture;
    end
  end

  always_ff @(posedge clk_i) begin
    stored_q <= stored;
  end

  // Read of CES1 returns, align both symbols
  logic aligned_valid_q;
  // The value and the bin have been used by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  stored_t aligned_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  stored_t stored_prev_q;
  logic stored_prev_valid_q;
  hm_chan_t first_read;
  hm_chan_t first_aligned_q;
  hm_chan_t second_aligned_q;
  hm_chan_t [NumAntennas-1:0] est_rdata[NumBanks];
  logic [HmExpWidth-1:0] shift_first;
  logic [HmExpWidth-1:0] shift_second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_prev_valid_q <= 1'b0;
      aligned_valid_q <= 1'b0;
    end else begin
      stored_prev_valid_q <= stored_valid_q && stored_q.second;
      aligned_valid_q <= stored_prev_valid_q;
    end
  end

  assign first_read = est_rdata[stored_prev_q.bank][stored_prev_q.antenna];
  assign shift_first = exp_common[stored_prev_q.bank][stored_prev_q.antenna] -
      exp_first_q[stored_prev_q.bank][stored_prev_q.antenna];
  assign shift_second = exp_common[stored_prev_q.bank][stored_prev_q.antenna] -
      exp_second_q[stored_prev_q.bank][stored_prev_q.antenna];

  always_ff @(posedge clk_i) begin
    stored_prev_q <= stored_q;
    aligned_tag_q <= stored_prev_q;
    first_aligned_q.re <= align_value(first_read.re, shift_first);
    first_aligned_q.im <= align_value(first_read.im, shift_first);
    second_aligned_q.re <= align_value(stored_prev_q.value.re, shift_second);
    second_aligned_q.im <= align_value(stored_prev_q.value.im, shift_second);
  end

  // Correlate CES2 with CES1
  corr_tag_t corr_tag;
  corr_tag_t corr_tag_out;
  logic corr_valid_out;
  logic signed [CorrWidth-1:0] corr_re;
  logic signed [CorrWidth-1:0] corr_im;

  assign corr_tag = '{
          first: aligned_tag_q.first,
          last: aligned_tag_q.last,
          counted:
          aligned_tag_q.occupied
          &&
          use_first_q[aligned_tag_q.bank][aligned_tag_q.antenna],
          bank: aligned_tag_q.bank
      };

  hm_cmult #(
      .AWidth   (HmChanWidth),
      .BWidth   (HmChanWidth),
      .OutWidth (CorrWidth),
      .Shift    (0),
      .Conjugate(1'b1)
  ) u_corr (
      .clk_i (clk_i),
      .a_re_i(second_aligned_q.re),
      .a_im_i(second_aligned_q.im),
      .b_re_i(first_aligned_q.re),
      .b_im_i(first_aligned_q.im),
      .p_re_o(corr_re),
      .p_im_o(corr_im)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(CmultLatency)
  ) u_corr_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (aligned_valid_q),
      .q_o   (corr_valid_out)
  );

  hm_delay #(
      .Width($bits(corr_tag_t)),
      .Depth(CmultLatency)
  ) u_corr_tag (
      .clk_i(clk_i),
      .d_i  (corr_tag),
      .q_o  (corr_tag_out)
  );

  // Sum the correlation and launch the phasor at the last beat
  logic signed [SumWidth-1:0] corr_sum_re_q;
  logic signed [SumWidth-1:0] corr_sum_im_q;
  logic signed [SumWidth-1:0] corr_next_re;
  logic signed [SumWidth-1:0] corr_next_im;
  logic launch_q;
  logic [BankWidth-1:0] launch_bank_q;

  assign corr_next_re = (corr_tag_out.first ? '0 : corr_sum_re_q) +
      (corr_tag_out.counted ? SumWidth'(corr_re) : '0);
  assign corr_next_im = (corr_tag_out.first ? '0 : corr_sum_im_q) +
      (corr_tag_out.counted ? SumWidth'(corr_im) : '0);

  always_ff @(posedge clk_i) begin
    if (corr_valid_out) begin
      corr_sum_re_q <= corr_next_re;
      corr_sum_im_q <= corr_next_im;
      launch_bank_q <= corr_tag_out.bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= corr_valid_out && corr_tag_out.last;
    end
  end

  logic phasor_valid;
  logic [BankWidth-1:0] phasor_bank;
  logic signed [31:0] phasor_angle_unused;
  logic signed [RotWidth-1:0] phasor_c;
  logic signed [RotWidth-1:0] phasor_s;

  hm_phasor #(
      .InWidth(SumWidth),
      .Stages (RotStages),
      .Negate (1'b0),
      .T      (logic [BankWidth-1:0])
  ) u_phasor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (launch_q),
      .in_user_i  (launch_bank_q),
      .re_i       (corr_sum_re_q),
      .im_i       (corr_sum_im_q),
      .out_valid_o(phasor_valid),
      .out_user_o (phasor_bank),
      .angle_o    (phasor_angle_unused),
      .cos_o      (phasor_c),
      .sin_o      (phasor_s)
  );

  // Noise divisor, one division per burst at CES2
  logic [CountWidth-1:0] active_count;
  logic [DivWidth-1:0] divisor;
  logic signed [DivWidth-1:0] dividend;
  logic divider_busy;
  logic divider_done;
  // The quotient is below 2^27 for every legal divisor
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DivWidth-1:0] quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BankWidth-1:0] divider_bank_q;

  assign active_count = CountWidth'($countones(
      use_first_q[wait_bank] & desc_q.ant_use[NumAntennas-1:0]
  ));
  assign divisor = (active_count == '0) ? DivWidth'(1) :
      DivWidth'(4 * 32'(beat_cfg.occ_half) * 32'(active_count) - 1);
  assign dividend = DivWidth'(active_count) <<< ScaleWidth;

  hm_divider #(
      .Width(DivWidth)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (take_second),
      .dividend_i(dividend),
      .divisor_i (divisor),
      .busy_o    (divider_busy),
      .done_o    (divider_done),
      .quotient_o(quotient)
  );

  always_ff @(posedge clk_i) begin
    if (take_second) begin
      divider_bank_q <= wait_bank;
    end
    if (divider_done) begin
      scale_q[divider_bank_q] <= ScaleWidth'(quotient);
    end
  end

  // Smoothing pass
  logic pass_start;
  logic [BankWidth-1:0] pass_pick;
  logic pass_found;
  logic [BankWidth-1:0] pass_bank_q;
  logic pass_abort;
  logic pass_busy;
  logic pass_done;
  logic pass_rd_en;
  logic [AddrWidth-1:0] pass_rd_addr;
  hm_chan_t [NumAntennas-1:0] pass_rd_first;
  hm_chan_t [NumAntennas-1:0] pass_rd_second;
  logic pass_wr_en;
  logic [AddrWidth-1:0] pass_wr_addr;
  hm_chan_t [NumAntennas-1:0] pass_wr_data;
  logic [NumAntennas-1:0][HmNoiseWidth-1:0] pass_noise;
  logic [NumAntennas-1:0][HmExpWidth-1:0] pass_shift_first;
  logic [NumAntennas-1:0][HmExpWidth-1:0] pass_shift_second;
  hm_chan_t [NumAntennas-1:0] second_rdata[NumBanks];

  always_comb begin
    pass_found = 1'b0;
    pass_pick  = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (state_q[b] == BankQueued) begin
        pass_found = 1'b1;
        pass_pick  = BankWidth'(b);
      end
    end
  end

  assign pass_start = pass_found && !pass_busy;
  assign pass_cfg   = cfg_slots_i[slot_q[pass_pick]];

  always_comb begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      pass_shift_first[a]  = exp_common[pass_pick][a] - exp_first_q[pass_pick][a];
      pass_shift_second[a] = exp_common[pass_pick][a] - exp_second_q[pass_pick][a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_bank_q <= '0;
    end else if (pass_start) begin
      pass_bank_q <= pass_pick;
    end
  end

  assign pass_rd_first  = est_rdata[pass_bank_q];
  assign pass_rd_second = second_rdata[pass_bank_q];

  hm_chest_smooth #(
      .Build(Build)
  ) u_smooth (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (pass_start),
      .abort_i       (pass_abort),
      .fft_log2_i    (pass_cfg.fft_log2),
      .occ_half_i    (pass_cfg.occ_half),
      .smooth_span_i (pass_cfg.smooth_span),
      .use_i         (use_q[pass_pick]),
      .shift_first_i (pass_shift_first),
      .shift_second_i(pass_shift_second),
      .rot_c_i       (rot_c_q[pass_pick]),
      .rot_s_i       (rot_s_q[pass_pick]),
      .scale_i       (scale_q[pass_pick]),
      .rd_en_o       (pass_rd_en),
      .rd_addr_o     (pass_rd_addr),
      .rd_first_i    (pass_rd_first),
      .rd_second_i   (pass_rd_second),
      .wr_en_o       (pass_wr_en),
      .wr_addr_o     (pass_wr_addr),
      .wr_data_o     (pass_wr_data),
      .busy_o        (pass_busy),
      .done_o        (pass_done),
      .noise_o       (pass_noise)
  );

  // Bank state
  logic [NumBanks-1:0] bank_cut;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_cut[b] = (state_q[b] != BankFree) &&
          ((cut_valid_i && cut_i.none_valid && cut_i.burst_id == burst_q[b] &&
            cut_i.replay == replay_q[b]) || bank_release_i[b]);
    end
  end

  assign pass_abort = pass_busy && bank_cut[pass_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        state_q[b] <= BankFree;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        case (state_q[b])
          BankFree: begin
            if (take_first && free_bank == BankWidth'(b)) begin
              state_q[b] <= BankCes1;
            end
          end
          BankCes1: begin
            if (capture && capture_bank == BankWidth'(b) && beat_q.last) begin
              state_q[b] <= BankWait2;
            end
          end
          BankWait2: begin
            if (take_second && wait_bank == BankWidth'(b)) begin
              state_q[b] <= BankCes2;
            end
          end
          BankCes2: begin
            if (capture && capture_bank == BankWidth'(b) && beat_q.last) begin
              state_q[b] <= BankRotate;
            end
          end
          BankRotate: begin
            if (phasor_valid && phasor_bank == BankWidth'(b)) begin
              state_q[b] <= BankQueued;
            end
          end
          BankQueued: begin
            if (pass_start && pass_pick == BankWidth'(b)) begin
              state_q[b] <= BankSmooth;
            end
          end
          BankSmooth: begin
            if (pass_done && pass_bank_q == BankWidth'(b)) begin
              state_q[b] <= BankReady;
            end
          end
          BankReady: begin
          end
          default: state_q[b] <= BankFree;
        endcase
        if (bank_cut[b]) begin
          state_q[b] <= BankFree;
        end
      end
    end
  end

  // Burst identity, masks and exponents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q  <= '0;
      replay_q <= '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        slot_q[b] <= '0;
        use_first_q[b] <= '0;
        use_q[b] <= '0;
        exp_first_q[b] <= '0;
        exp_second_q[b] <= '0;
      end
    end else begin
      if (take_first) begin
        burst_q[free_bank] <= desc_q.burst_id;
        replay_q[free_bank] <= desc_q.replay;
        slot_q[free_bank] <= desc_q.slot;
        use_first_q[free_bank] <= desc_q.ant_use[NumAntennas-1:0];
        for (int unsigned a = 0; a < NumAntennas; a++) begin
          exp_first_q[free_bank][a] <= desc_q.exponent[a];
        end
      end
      if (take_second) begin
        use_q[wait_bank] <= use_first_q[wait_bank] & desc_q.ant_use[NumAntennas-1:0];
        for (int unsigned a = 0; a < NumAntennas; a++) begin
          exp_second_q[wait_bank][a] <= desc_q.exponent[a];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        exp_common[b][a] = (exp_first_q[b][a] > exp_second_q[b][a]) ? exp_first_q[b][a] :
            exp_second_q[b][a];
      end
    end
  end

  // Phasor and noise results
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (phasor_valid && phasor_bank == BankWidth'(b) && state_q[b] == BankRotate) begin
        rot_c_q[b] <= phasor_c;
        rot_s_q[b] <= phasor_s;
      end
      if (pass_done && pass_bank_q == BankWidth'(b)) begin
        noise_q[b] <= pass_noise;
      end
    end
  end

  // Read port registers
  logic rd_valid_q;
  logic [BankWidth-1:0] rd_bank_q;
  logic [BankWidth-1:0] rd_bank_out_q;
  logic [AddrWidth-1:0] rd_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= ch_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_bank_q <= ch_rd_bank_i;
    rd_bin_q <= AddrWidth'(ch_rd_bin_i);
    rd_bank_out_q <= rd_bank_q;
  end

  assign ch_rd_data_o = est_rdata[rd_bank_out_q];

  // Memories, one pair per bank and antenna
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic bank_smooth;
    logic bank_ready;

    assign bank_smooth = (state_q[b] == BankSmooth) && (pass_bank_q == BankWidth'(b));
    assign bank_ready  = (state_q[b] == BankReady);

    for (genvar a = 0; a < NumAntennas; a++) begin : g_ant
      logic stored_here;
      logic est_wen;
      logic [AddrWidth-1:0] est_waddr;
      hm_chan_t est_wdata;
      logic est_ren;
      logic [AddrWidth-1:0] est_raddr;
      logic second_en;
      logic second_we;
      logic [AddrWidth-1:0] second_addr;

      assign stored_here = stored_valid_q && stored_q.bank == BankWidth'(b) &&
          stored_q.antenna == AntIdxWidth'(a);

      // Estimate array, CES1 first
      always_comb begin
        est_wen   = 1'b0;
        est_waddr = stored_q.bin;
        est_wdata = stored_q.value;
        est_ren   = 1'b0;
        est_raddr = stored_q.bin;
        if (stored_here && !stored_q.second) begin
          est_wen = stored_q.occupied;
        end else if (bank_smooth) begin
          est_wen   = pass_wr_en;
          est_waddr = pass_wr_addr;
          est_wdata = pass_wr_data[a];
        end
        if (bank_ready) begin
          est_ren   = rd_valid_q && rd_bank_q == BankWidth'(b);
          est_raddr = rd_bin_q;
        end else if (bank_smooth) begin
          est_ren   = pass_rd_en;
          est_raddr = pass_rd_addr;
        end else if (stored_here && stored_q.second) begin
          est_ren = 1'b1;
        end
      end

      hm_ram_1r1w #(
          .Depth(Depth),
          .Width(WordWidth)
      ) u_est (
          .clk_i  (clk_i),
          .wen_i  (est_wen),
          .waddr_i(est_waddr),
          .wdata_i(est_wdata),
          .ren_i  (est_ren),
          .raddr_i(est_raddr),
          .rdata_o(est_rdata[b][a])
      );

      // CES2 array
      always_comb begin
        second_en   = 1'b0;
        second_we   = 1'b0;
        second_addr = stored_q.bin;
        if (stored_here && stored_q.second) begin
          second_en = stored_q.occupied;
          second_we = 1'b1;
        end else if (bank_smooth) begin
          second_en   = pass_rd_en;
          second_addr = pass_rd_addr;
        end
      end

      hm_ram_sp #(
          .Depth(Depth),
          .Width(WordWidth)
      ) u_second (
          .clk_i  (clk_i),
          .en_i   (second_en),
          .we_i   (second_we),
          .addr_i (second_addr),
          .wdata_i(stored_q.value),
          .rdata_o(second_rdata[b][a])
      );
    end

    // Status
    assign bank_valid_o[b]  = state_q[b] != BankFree;
    assign bank_ready_o[b]  = bank_ready;
    assign bank_burst_o[b]  = burst_q[b];
    assign bank_replay_o[b] = replay_q[b];
    assign bank_exp_o[b]    = exp_common[b];
    assign noise_var_o[b]   = noise_q[b];

  end

  assign bank_free_o = free_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o <= 1'b0;
    end else begin
      error_o <= frame_error;
    end
  end

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (ReadLatency == 2)
    else $fatal(1, "hm_chest: the read port has two register stages");
  end

  a_desc_registered :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) frame_start |-> desc_valid_q);
  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) desc_valid_i == (bin_valid_i &&
                                                                          bin_i.first));
  a_release_owned :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) bank_release_i[0] |-> bank_valid_o[0]);
  a_release_owned_1 :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) bank_release_i[1] |-> bank_valid_o[1]);
  a_read_ready :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
                   ch_rd_valid_i |-> bank_ready_o[ch_rd_bank_i]);
  a_divider_free :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) take_second |-> !divider_busy);
  a_start_queued :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
                   pass_start |-> state_q[pass_pick] == BankQueued);
  a_one_stream :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) frame_start |-> !capture_q);
  a_distinct_bursts :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
                   state_q[0] != BankFree && state_q[1] != BankFree
                   |-> !(burst_q[0] == burst_q[1] && replay_q[0] == replay_q[1]));
  a_phasor_expected :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
                   phasor_valid |-> state_q[phasor_bank] inside {
      BankRotate, BankFree, BankCes1, BankWait2});
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
