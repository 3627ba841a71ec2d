// Channel estimator

module hm_chest
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildDefault,
    parameter  type         bin_t       = hm_bin_t,
    parameter  type         desc_t      = hm_desc_t,
    parameter  type         cut_t       = hm_cut_t,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned NumBanks    = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input hm_cfg_slots_t cfg_slots_i,
    input logic bin_valid_i,
    input bin_t bin_i,
    input logic desc_valid_i,
    input desc_t desc_i,
    input logic cut_valid_i,
    // Only the identity and none_valid of a cut matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input cut_t cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumBanks-1:0] bank_release_i,
    output logic bank_free_o,
    output logic [NumBanks-1:0] bank_valid_o,
    output logic [NumBanks-1:0] bank_ready_o,
    output logic [NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst_o,
    output logic [NumBanks-1:0] bank_replay_o,
    output logic [NumBanks-1:0][NumAntennas-1:0][HmExpWidth-1:0] bank_exp_o,
    output logic [NumBanks-1:0][NumAntennas-1:0][HmNoiseWidth-1:0] noise_var_o,
    input logic ch_rd_valid_i,
    input logic ch_rd_bank_i,
    // Bins above the build's largest FFT size are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [HmBinWidth-1:0] ch_rd_bin_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hm_chan_t [NumAntennas-1:0] ch_rd_data_o,
    output logic check_fail_o,
    output logic [HmBurstIdWidth-1:0] check_burst_o,
    output logic error_o
);

  localparam int unsigned ReadLatency = 2;
  localparam int unsigned AddrWidth = Build.fft_max_log2;
  localparam int unsigned BankWidth = 1;
  localparam int unsigned AntIdxWidth = hm_clog2(NumAntennas);
  localparam int unsigned ValueWidth = HmBinDataWidth + 1;
  localparam int unsigned RotWidth = 16;
  localparam int unsigned ScaleWidth = 28;
  localparam int unsigned DivWidth = 32;
  localparam int unsigned CountWidth = hm_clog2(NumAntennas + 1);
  localparam int unsigned SumWidth = 2 * (HmChanWidth + 2) + AddrWidth + AntIdxWidth + 1;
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
  logic [NumBanks-1:0] data_seen_q;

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

  // Last cuts that leave no valid symbol, per context
  // Four are kept because the frames of a cut burst that are already in the FFT still arrive
  // while further bursts are cut. A late CES1 of a cut burst that is not recognized holds a bank
  // until the next CES1 of its context.
  localparam int unsigned CutDepth = 4;

  logic [1:0][CutDepth-1:0] cut_seen_q;
  logic [1:0][CutDepth-1:0][HmBurstIdWidth-1:0] cut_burst_q;
  logic [CutDepth-1:0] cut_match;
  logic frame_start;
  logic frame_cut;
  logic frame_first_kind;
  logic frame_second_kind;
  logic frame_data_kind;

  assign frame_start = beat_valid_q && beat_q.first;
  assign frame_first_kind = desc_q.kind == HmFrameCes1;
  assign frame_second_kind = desc_q.kind == HmFrameCes2;
  assign frame_data_kind = desc_q.kind == HmFrameData;

  always_comb begin
    for (int unsigned e = 0; e < CutDepth; e++) begin
      cut_match[e] = cut_seen_q[desc_q.replay][e]
          && (cut_burst_q[desc_q.replay][e] == desc_q.burst_id);
    end
  end

  assign frame_cut = |cut_match;

  // Let a live cut with none valid also cover the replay context. The entry of a stored
  // burst is then dropped, but its replayed CES frames can already be in the FFT, and a
  // replayed CES1 that took a bank would hold it until reset.
  logic [1:0] cut_covers;

  assign cut_covers[0] = !cut_i.replay;
  assign cut_covers[1] = 1'b1;

  // Forget the cuts of a context at a CES1 that is not cut, and shift a new cut in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q  <= '0;
      cut_burst_q <= '0;
    end else begin
      for (int unsigned c = 0; c < 2; c++) begin
        automatic logic [CutDepth-1:0] seen = cut_seen_q[c];
        if (frame_start && frame_first_kind && !frame_cut && (desc_q.replay == 1'(c))) begin
          seen = '0;
        end
        if (cut_valid_i && cut_i.none_valid && cut_covers[c]) begin
          cut_seen_q[c]  <= {seen[CutDepth-2:0], 1'b1};
          cut_burst_q[c] <= {cut_burst_q[c][CutDepth-2:0], cut_i.burst_id};
        end else begin
          cut_seen_q[c] <= seen;
        end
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

  // Last CES1 of each context
  // Frames of one context arrive in burst order, so a CES2 without a waiting bank whose burst
  // sent the last CES1 of its context was cut or found no bank at CES1, and is dropped silently.
  logic [1:0] last_first_valid_q;
  logic [1:0][HmBurstIdWidth-1:0] last_first_burst_q;
  logic second_orphan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_first_valid_q <= '0;
      last_first_burst_q <= '0;
    end else if (frame_start && frame_first_kind) begin
      last_first_valid_q[desc_q.replay] <= 1'b1;
      last_first_burst_q[desc_q.replay] <= desc_q.burst_id;
    end
  end

  assign second_orphan = !(last_first_valid_q[desc_q.replay] &&
                           last_first_burst_q[desc_q.replay] == desc_q.burst_id);

  logic take_first;
  logic take_second;
  logic frame_error;

  assign take_first = frame_start && frame_first_kind && !frame_cut && free_found;
  assign take_second = frame_start && frame_second_kind && !frame_cut && wait_found;
  assign frame_error = frame_start && !frame_cut &&
      ((frame_first_kind && !free_found) || (frame_second_kind && !wait_found && second_orphan));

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

  // Register the geometry of every slot
  // A slot is never rewritten while a frame that names it is in flight, so the beats see the
  // same values as the slot itself and the configuration port is kept off the beat path.
  logic [HmNumSlots-1:0][  HmFftLog2Width-1:0] slot_log2_q;
  logic [HmNumSlots-1:0][HmHalfWidthWidth-1:0] slot_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_log2_q <= '0;
      slot_half_q <= '0;
    end else begin
      for (int unsigned s = 0; s < HmNumSlots; s++) begin
        slot_log2_q[s] <= cfg_slots_i[s].fft_log2;
        slot_half_q[s] <= cfg_slots_i[s].occ_half;
      end
    end
  end

  // Occupied band and CES value of the beat
  // The pass reads its own fields of a slot
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t pass_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmHalfWidthWidth-1:0] beat_half;
  logic [AddrWidth:0] fft_size;
  logic [AddrWidth:0] beat_bin;
  logic [AddrWidth:0] occ_half;
  logic beat_occupied;
  logic [HmBinWidth-1:0] ces_index;
  logic ces_negative;
  logic signed [ValueWidth-1:0] flipped_re;
  logic signed [ValueWidth-1:0] flipped_im;
  stored_t stored;

  assign beat_half = slot_half_q[capture_slot];
  assign fft_size = (AddrWidth + 1)'(1) << slot_log2_q[capture_slot];
  assign beat_bin = (AddrWidth + 1)'(beat_q.bin);
  assign occ_half = (AddrWidth + 1)'(beat_half);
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

  // Common rotation from the CES2 beats and the CES1 words read beside them
  hm_chan_t [NumBanks-1:0][NumAntennas-1:0] est_rdata;
  logic beat_second;
  logic beat_counted;
  logic [HmExpWidth-1:0] beat_shift_first;
  logic [HmExpWidth-1:0] beat_shift_second;
  logic phasor_valid;
  logic [BankWidth-1:0] phasor_bank;
  logic signed [RotWidth-1:0] phasor_c;
  logic signed [RotWidth-1:0] phasor_s;

  assign beat_second = stored_valid_q && stored_q.second;
  // Count CES2 beats against both symbols' sets, because the lane of an antenna dropped
  // after CES1 still carries beats
  assign beat_counted = stored_q.occupied && use_q[stored_q.bank][stored_q.antenna];
  assign beat_shift_first = exp_common[stored_q.bank][stored_q.antenna] -
      exp_first_q[stored_q.bank][stored_q.antenna];
  assign beat_shift_second = exp_common[stored_q.bank][stored_q.antenna] -
      exp_second_q[stored_q.bank][stored_q.antenna];

  hm_chest_rotation #(
      .Build   (Build),
      .NumBanks(NumBanks)
  ) u_rotation (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_second),
      .beat_first_i  (stored_q.first),
      .beat_last_i   (stored_q.last),
      .beat_counted_i(beat_counted),
      .beat_bank_i   (stored_q.bank),
      .beat_antenna_i(stored_q.antenna),
      .beat_value_i  (stored_q.value),
      .shift_first_i (beat_shift_first),
      .shift_second_i(beat_shift_second),
      .first_words_i (est_rdata),
      .phasor_valid_o(phasor_valid),
      .phasor_bank_o (phasor_bank),
      .phasor_c_o    (phasor_c),
      .phasor_s_o    (phasor_s)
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
      DivWidth'(4 * 32'(beat_half) * 32'(active_count) - 1);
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
  logic pass_sums_done;
  logic signed [SumWidth-1:0] pass_corr_re;
  logic signed [SumWidth-1:0] pass_corr_im;
  logic signed [SumWidth-1:0] pass_energy;
  logic [NumAntennas-1:0][HmExpWidth-1:0] pass_shift_first;
  logic [NumAntennas-1:0][HmExpWidth-1:0] pass_shift_second;
  hm_chan_t [NumBanks-1:0][NumAntennas-1:0] second_rdata;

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
      .sums_done_o   (pass_sums_done),
      .corr_re_o     (pass_corr_re),
      .corr_im_o     (pass_corr_im),
      .energy_o      (pass_energy),
      .noise_o       (pass_noise)
  );

  // Note the data frames that reach each bank's burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_seen_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (take_first && free_bank == BankWidth'(b)) begin
          data_seen_q[b] <= 1'b0;
        end else if (frame_start && frame_data_kind && state_q[b] != BankFree &&
                     desc_q.burst_id == burst_q[b] && desc_q.replay == replay_q[b]) begin
          data_seen_q[b] <= 1'b1;
        end
      end
    end
  end

  // Bank state
  // Free a bank that no data frame has reached at the CES1 of another burst in its context.
  // Frames of one context arrive in burst order, so that burst gets no more frames. It was cut
  // before its CES1 arrived and the cut memory had dropped the cut, and nothing else would
  // release the bank.
  logic [NumBanks-1:0] bank_stale;
  logic [NumBanks-1:0] bank_cut;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_stale[b] = (state_q[b] != BankFree) && frame_start && frame_first_kind &&
          (desc_q.replay == replay_q[b]) && (desc_q.burst_id != burst_q[b]) && !data_seen_q[b];
      bank_cut[b] = (state_q[b] != BankFree) &&
          ((cut_valid_i && cut_i.none_valid && cut_i.burst_id == burst_q[b] &&
            cut_covers[replay_q[b]]) || bank_release_i[b] || bank_stale[b]);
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

  // Coherence check of a live burst
  logic check_start;

  assign check_start = pass_sums_done && !replay_q[pass_bank_q];

  hm_chest_check #(
      .SumWidth(SumWidth)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (check_start),
      .abort_i  (pass_abort),
      .corr_re_i(pass_corr_re),
      .corr_im_i(pass_corr_im),
      .energy_i (pass_energy),
      .burst_i  (burst_q[pass_bank_q]),
      .fail_o   (check_fail_o),
      .burst_o  (check_burst_o)
  );

  // Read port, the request goes straight to the arrays and the word is registered
  logic [BankWidth-1:0] rd_bank_q;
  hm_chan_t [NumAntennas-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    rd_bank_q <= ch_rd_bank_i;
    rd_data_q <= est_rdata[rd_bank_q];
  end

  assign ch_rd_data_o = rd_data_q;

  // Memories, one pair per bank and antenna
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic bank_smooth;
    logic bank_ready;

    assign bank_smooth = (state_q[b] == BankSmooth) && (pass_bank_q == BankWidth'(b));
    assign bank_ready  = (state_q[b] == BankReady);

    hm_chest_store #(
        .Build(Build)
    ) u_store (
        .clk_i           (clk_i),
        .store_valid_i   (stored_valid_q && stored_q.bank == BankWidth'(b)),
        .store_second_i  (stored_q.second),
        .store_occupied_i(stored_q.occupied),
        .store_antenna_i (stored_q.antenna),
        .store_bin_i     (stored_q.bin),
        .store_value_i   (stored_q.value),
        .smooth_i        (bank_smooth),
        .pass_rd_en_i    (pass_rd_en),
        .pass_rd_addr_i  (pass_rd_addr),
        .pass_wr_en_i    (pass_wr_en),
        .pass_wr_addr_i  (pass_wr_addr),
        .pass_wr_data_i  (pass_wr_data),
        .ready_i         (bank_ready),
        .rd_valid_i      (ch_rd_valid_i && ch_rd_bank_i == BankWidth'(b)),
        .rd_bin_i        (AddrWidth'(ch_rd_bin_i)),
        .est_rdata_o     (est_rdata[b]),
        .second_rdata_o  (second_rdata[b])
    );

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
