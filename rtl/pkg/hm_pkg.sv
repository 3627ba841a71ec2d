// Haramosh-OFDMRX package

package hm_pkg;

  // Not every build or unit uses every shared constant
  /* verilator lint_off UNUSEDPARAM */

  // Fixed sizes of the air interface and the largest build
  localparam int unsigned HmMaxAntennas = 4;
  localparam int unsigned HmAntIdxWidth = 2;
  localparam int unsigned HmMinFftLog2 = 7;
  localparam int unsigned HmMaxFftLog2 = 11;
  localparam int unsigned HmFftLog2Width = 4;
  localparam int unsigned HmBinWidth = HmMaxFftLog2;
  localparam int unsigned HmCpWidth = 10;
  localparam int unsigned HmPeriodWidth = 7;
  localparam int unsigned HmSymIdxWidth = 10;
  localparam int unsigned HmTimeWidth = 24;
  localparam int unsigned HmBurstIdWidth = 8;
  localparam int unsigned HmNumSlots = 4;
  localparam int unsigned HmSlotWidth = 2;
  localparam int unsigned HmTagWidth = 8;
  localparam int unsigned HmMaxPilotPairs = 16;
  localparam int unsigned HmPilotCountWidth = 5;
  localparam int unsigned HmWindowWidth = 5;

  // Sample and arithmetic formats
  localparam int unsigned HmAdcWidth = 12;
  localparam int unsigned HmSampleWidth = 12;
  localparam int unsigned HmCaptureWidth = 10;
  localparam int unsigned HmRotWidth = 14;
  localparam int unsigned HmBinDataWidth = 18;
  localparam int unsigned HmExpWidth = 4;
  localparam int unsigned HmFreqWidth = 32;
  localparam int unsigned HmPhaseWidth = 32;
  localparam int unsigned HmChanWidth = 16;
  localparam int unsigned HmNoiseWidth = 16;
  localparam int unsigned HmEqWidth = 16;
  localparam int unsigned HmReliabilityWidth = 16;
  localparam int unsigned HmSnrWidth = 8;
  localparam int unsigned HmMetricWidth = 16;
  localparam int unsigned HmCoarseWidth = 12;
  localparam int unsigned HmLlrWidth = 6;
  localparam int unsigned HmLlrLanes = 8;
  localparam int unsigned HmAgcWidth = 7;
  localparam int unsigned HmThresholdWidth = 16;
  localparam int unsigned HmPlateauWidth = 8;
  localparam int unsigned HmSymCountWidth = 10;
  localparam int unsigned HmTrackPeriodWidth = 4;
  localparam int unsigned HmHalfWidthWidth = 10;

  // Output stream
  localparam int unsigned HmOutDataWidth = HmLlrLanes * HmLlrWidth;

  // Pipeline latencies of shared blocks
  localparam int unsigned HmMultLatency = 2;
  localparam int unsigned HmChestReadLatency = 2;

  // Symbol-buffer credits: the most that live and replay frames may hold,
  // and one hm_eq slot per credit. Live frames keep three, as the landing of
  // frequency updates and window shifts at data symbol d + 3 requires.
  localparam int unsigned HmSymbolCredits = 3;
  localparam int unsigned HmReplayCredits = 2;
  localparam int unsigned HmSymbolSlots = HmSymbolCredits + HmReplayCredits;

  // FFT window advance into the prefix, in samples
  localparam int unsigned HmWindowAdvance = 4;

  // Build configuration
  typedef struct packed {
    int unsigned num_antennas;
    int unsigned fft_max_log2;
    int unsigned replay_depth;
    int unsigned ring_depth;
  } hm_build_t;

  localparam hm_build_t HmBuildLarge = '{
      num_antennas: 4,
      fft_max_log2: 11,
      replay_depth: 16384,
      ring_depth: 4096
  };

  localparam hm_build_t HmBuildSmall = '{
      num_antennas: 2,
      fft_max_log2: 9,
      replay_depth: 4096,
      ring_depth: 1024
  };

  // Reduced sizes of the largest units for layout, never shipped
  localparam hm_build_t HmBuildReduced = '{
      num_antennas: 2,
      fft_max_log2: 7,
      replay_depth: 1024,
      ring_depth: 256
  };

  // Modulation codes
  typedef enum logic [2:0] {
    HmModBpsk  = 3'd0,
    HmModQpsk  = 3'd1,
    HmModQam16 = 3'd2,
    HmModQam64 = 3'd3,
    HmModQam256 = 3'd4
  } hm_mod_e;

  // Run-time burst configuration
  typedef struct packed {
    logic [HmTagWidth-1:0] tag;
    logic [HmFftLog2Width-1:0] fft_log2;
    logic [HmCpWidth-1:0] cp_len;
    logic [HmPeriodWidth-1:0] sample_period;
    logic [HmMaxAntennas-1:0] ant_mask;
    logic [HmHalfWidthWidth-1:0] occ_half;
    logic [HmPilotCountWidth-1:0] pilot_pairs;
    logic [HmMaxPilotPairs-1:0][HmBinWidth-1:0] pilot_bin;
    hm_mod_e modulation;
    logic [HmSymCountWidth-1:0] num_symbols;
    logic [HmTrackPeriodWidth-1:0] track_period;
    logic block_mode;
    logic [2:0] smooth_span;
    logic [HmWindowWidth-1:0] acq_window;
    logic [HmThresholdWidth-1:0] det_threshold;
    logic [HmPlateauWidth-1:0] det_plateau;
  } hm_cfg_t;

  typedef hm_cfg_t [HmNumSlots-1:0] hm_cfg_slots_t;

  // Sample stream from hm_ingress
  typedef struct packed {
    logic [HmAntIdxWidth-1:0] antenna;
    logic [HmTimeWidth-1:0] time_index;
    logic vector_last;
    logic clipped;
    logic substituted;
    logic signed [HmSampleWidth-1:0] re;
    logic signed [HmSampleWidth-1:0] im;
  } hm_sample_t;

  // Burst candidate from hm_detect
  typedef struct packed {
    logic [HmTimeWidth-1:0] coarse_start;
    logic [HmMetricWidth-1:0] peak_metric;
  } hm_candidate_t;

  // Training-block pair sent from hm_acq to hm_fine
  typedef struct packed {
    logic [HmAntIdxWidth-1:0] antenna;
    logic [HmBinWidth-1:0] lag;
    logic last;
    logic signed [HmSampleWidth-1:0] right_re;
    logic signed [HmSampleWidth-1:0] right_im;
    logic signed [HmSampleWidth-1:0] left_re;
    logic signed [HmSampleWidth-1:0] left_im;
  } hm_pair_t;

  // Acquisition result from hm_acq
  typedef struct packed {
    logic locked;
    logic [HmTimeWidth-1:0] start;
    logic signed [HmCoarseWidth-1:0] coarse_offset;
    logic [HmMetricWidth-1:0] peak_metric;
  } hm_acq_result_t;

  // Fine estimate from hm_fine
  typedef struct packed {
    logic in_range;
    logic signed [HmFreqWidth-1:0] freq;
    logic signed [HmFreqWidth-1:0] residual;
  } hm_fine_t;

  // Frame kinds
  typedef enum logic [1:0] {
    HmFrameCes1 = 2'd0,
    HmFrameCes2 = 2'd1,
    HmFrameData = 2'd2,
    HmFrameClose = 2'd3
  } hm_frame_kind_e;

  // Frame descriptor, travels beside every frame
  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    hm_frame_kind_e kind;
    logic [HmSymIdxWidth-1:0] symbol;
    logic last_symbol;
    logic emit;
    logic aborted;
    logic fallback;
    // Lanes of the frame, fixed for the burst
    logic [HmMaxAntennas-1:0] ant_frame;
    // Antennas combined, without those dropped
    logic [HmMaxAntennas-1:0] ant_use;
    logic [HmMaxAntennas-1:0][HmExpWidth-1:0] exponent;
    logic [HmTimeWidth-1:0] first_time;
    logic signed [HmFreqWidth-1:0] freq;
  } hm_desc_t;

  // Burst admitted by hm_ctrl for the frame scheduler
  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    logic [HmTimeWidth-1:0] start;
    logic signed [HmFreqWidth-1:0] freq;
    logic emit;
    logic fallback;
  } hm_burst_t;

  // Burst end ordered by hm_ctrl (cut-off, stall abort or overflow)
  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] last_valid;
    logic none_valid;
  } hm_cut_t;

  // Frame request from the frame scheduler
  typedef struct packed {
    logic replay;
    logic [HmTimeWidth-1:0] first_sample;
    logic [HmCpWidth-1:0] prefix_skipped;
    logic [HmFftLog2Width-1:0] fft_log2;
    logic [HmMaxAntennas-1:0] ant_mask;
    hm_desc_t desc;
  } hm_frame_req_t;

  // Frame sample beat from the input ring or replay store
  typedef struct packed {
    logic first;
    logic last;
    logic [HmAntIdxWidth-1:0] antenna;
    logic signed [HmSampleWidth-1:0] re;
    logic signed [HmSampleWidth-1:0] im;
  } hm_frame_beat_t;

  // Derotated beat from hm_nco
  typedef struct packed {
    logic first;
    logic last;
    logic [HmAntIdxWidth-1:0] antenna;
    logic signed [HmRotWidth-1:0] re;
    logic signed [HmRotWidth-1:0] im;
  } hm_rot_beat_t;

  // Bin stream from hm_fft, bit-reversed bin order
  typedef struct packed {
    logic first;
    logic last;
    logic [HmBinWidth-1:0] bin;
    logic [HmAntIdxWidth-1:0] antenna;
    logic signed [HmBinDataWidth-1:0] re;
    logic signed [HmBinDataWidth-1:0] im;
  } hm_bin_t;

  // NCO frequency update from hm_track, applied from data frame symbol on
  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic signed [HmFreqWidth-1:0] delta;
  } hm_nco_update_t;

  // Window shift order from hm_track to the frame scheduler, applied from data frame symbol on
  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic later;
  } hm_window_shift_t;

  // Combined pilot pair from hm_eq to hm_track
  typedef struct packed {
    logic first;
    logic last;
    logic [HmPilotCountWidth-1:0] pair;
    logic signed [HmEqWidth-1:0] lower_re;
    logic signed [HmEqWidth-1:0] lower_im;
    logic signed [HmEqWidth-1:0] upper_re;
    logic signed [HmEqWidth-1:0] upper_im;
  } hm_pilot_t;

  // Per-symbol correction from hm_track to hm_eq
  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic signed [HmEqWidth-1:0] cpe_cos;
    logic signed [HmEqWidth-1:0] cpe_sin;
    logic signed [HmEqWidth-1:0] slope;
    logic [HmSnrWidth-1:0] snr;
  } hm_track_corr_t;

  // Record flags
  typedef struct packed {
    logic first;
    logic last;
    logic aborted;
    logic fallback;
    logic ant_drop;
  } hm_rec_flags_t;

  // Record header fields
  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic [HmTagWidth-1:0] tag;
    logic [HmSnrWidth-1:0] snr;
    hm_rec_flags_t flags;
  } hm_rec_header_t;

  // Equalized record beat from hm_eq to hm_demap
  typedef struct packed {
    logic header;
    logic last;
    hm_rec_header_t hdr;
    hm_mod_e modulation;
    logic signed [HmEqWidth-1:0] re;
    logic signed [HmEqWidth-1:0] im;
    logic [HmReliabilityWidth-1:0] reliability;
  } hm_eq_rec_t;

  // Bursts admitted and not yet closed by their final record. hm_ctrl admits
  // no more, and hm_eq sizes its table of pending cuts from it.
  localparam int unsigned HmMaxOpenBursts = 8;

  // Build chosen by the file list
`ifdef HM_BUILD_SMALL
  localparam hm_build_t HmBuildDefault = HmBuildSmall;
`elsif HM_BUILD_REDUCED
  localparam hm_build_t HmBuildDefault = HmBuildReduced;
`else
  localparam hm_build_t HmBuildDefault = HmBuildLarge;
`endif
  /* verilator lint_on UNUSEDPARAM */

  // Helpers
  function automatic int unsigned hm_clog2(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  // Replay store
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned HmReplayEntries = 4;
  localparam int unsigned HmReplayEntryWidth = 2;
  localparam int unsigned HmReplayMinFrame = 128;
  localparam int unsigned HmReplayFreeWidth = 15;
  localparam int unsigned HmFrameIdxWidth = HmSymIdxWidth + 1;
  localparam int unsigned HmReplayTimeoutWidth = 24;
  /* verilator lint_on UNUSEDPARAM */

  // Replay aborted by its timeout
  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    logic [HmSymIdxWidth-1:0] last_valid;
    logic none_valid;
    logic [HmSymCountWidth-1:0] dropped;
  } hm_replay_abort_t;

endpackage
