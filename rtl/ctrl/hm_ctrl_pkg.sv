// Control unit package

package hm_ctrl_pkg;

  import hm_pkg::*;

  // APB geometry
  localparam int unsigned HmApbAddrWidth = 12;
  localparam int unsigned HmApbDataWidth = 32;
  localparam int unsigned HmApbStrbWidth = HmApbDataWidth / 8;

  // Register offsets, each block of words by its first offset
  localparam logic [HmApbAddrWidth-1:0] HmRegId = 12'h000;
  localparam logic [HmApbAddrWidth-1:0] HmRegBuild = 12'h004;
  localparam logic [HmApbAddrWidth-1:0] HmRegCtrl = 12'h008;
  localparam logic [HmApbAddrWidth-1:0] HmRegStatus = 12'h00C;
  localparam logic [HmApbAddrWidth-1:0] HmRegIrqStatus = 12'h010;
  localparam logic [HmApbAddrWidth-1:0] HmRegIrqEnable = 12'h014;
  localparam logic [HmApbAddrWidth-1:0] HmRegReplayStatus = 12'h018;
  localparam logic [HmApbAddrWidth-1:0] HmRegAgc = 12'h020;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgTag = 12'h040;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgPilot = 12'h080;
  localparam logic [HmApbAddrWidth-1:0] HmRegCounter = 12'h100;
  localparam logic [HmApbAddrWidth-1:0] HmRegLastBurst = 12'h140;
  localparam logic [HmApbAddrWidth-1:0] HmRegAntPower = 12'h160;

  // Identification
  localparam logic [15:0] HmIdCode = 16'h484D;
  localparam logic [7:0] HmIdMajor = 8'd1;
  localparam logic [7:0] HmIdMinor = 8'd0;

  // Control register bits
  localparam int unsigned HmCtrlEnableBit = 0;
  localparam int unsigned HmCtrlCommitBit = 1;
  localparam int unsigned HmCtrlClearBit = 2;

  // Commit results
  typedef enum logic [1:0] {
    HmResultNone     = 2'd0,
    HmResultApplied  = 2'd1,
    HmResultRejected = 2'd2
  } hm_commit_result_e;

  // Validator reason codes, lowest failing code wins
  localparam int unsigned HmReasonWidth = 5;
  typedef enum logic [HmReasonWidth-1:0] {
    HmReasonNone         = 5'd0,
    HmReasonFftSize      = 5'd1,
    HmReasonPrefix       = 5'd2,
    HmReasonPeriod       = 5'd3,
    HmReasonAntMask      = 5'd4,
    HmReasonFftSlots     = 5'd5,
    HmReasonOccHalf      = 5'd6,
    HmReasonPilotCount   = 5'd7,
    HmReasonPilotRange   = 5'd8,
    HmReasonPilotOverlap = 5'd9,
    HmReasonPilotSpan    = 5'd10,
    HmReasonModulation   = 5'd11,
    HmReasonSymbols      = 5'd12,
    HmReasonTrackPeriod  = 5'd13,
    HmReasonSmoothSpan   = 5'd14,
    HmReasonAcqWindow    = 5'd15,
    HmReasonReplayFit    = 5'd16,
    HmReasonReplaySlot   = 5'd17,
    HmReasonBusy         = 5'd18,
    HmReasonPlateau      = 5'd19,
    HmReasonNarrowBand   = 5'd20
  } hm_reason_e;

  // Number of validator rules, codes 1 to HmNumRules
  // Code 18 comes from the commit logic and is never raised by the validator.
  localparam int unsigned HmNumRules = 20;

  // Narrowest legal occupied half-width. Below it the data symbols raise detector candidates that
  // lock in acquisition and preempt their own burst.
  localparam int unsigned HmMinOccHalf = 32;

  // Plateau room at the candidate vector, one entry per det_threshold bin
  localparam int unsigned HmPlateauBinWidth = 4;
  localparam int unsigned HmPlateauFractionWidth = 10;
  localparam int unsigned HmPlateauMargin = 17;

  typedef struct packed {
    logic reached;
    logic [HmPlateauFractionWidth-1:0] fraction;
  } hm_plateau_room_t;

  // Plateau room of each threshold bin as {reached, fraction}, bin 0 last
  // Entry b is floor(1024 (1 - k/N)), k being the plateau start of a 10 dB burst at the bin's
  // highest threshold. Such a burst never reaches the top three bins, which leave no room.
  localparam hm_plateau_room_t [2**HmPlateauBinWidth-1:0] HmPlateauRoom = {
      {1'b0, 10'd0},
      {1'b0, 10'd0},
      {1'b0, 10'd0},
      {1'b1, 10'd15},
      {1'b1, 10'd85},
      {1'b1, 10'd153},
      {1'b1, 10'd220},
      {1'b1, 10'd286},
      {1'b1, 10'd351},
      {1'b1, 10'd416},
      {1'b1, 10'd481},
      {1'b1, 10'd547},
      {1'b1, 10'd614},
      {1'b1, 10'd684},
      {1'b1, 10'd760},
      {1'b1, 10'd848}
  };

  // Look up the plateau room of a threshold bin
  function automatic hm_plateau_room_t hm_plateau_room(input logic [HmPlateauBinWidth-1:0] bin);
    return HmPlateauRoom[bin];
  endfunction

  // Sequencer front states
  typedef enum logic [2:0] {
    HmSeqIdle    = 3'd0,
    HmSeqAcquire = 3'd1,
    HmSeqFine    = 3'd2,
    HmSeqAdmit   = 3'd3
  } hm_seq_state_e;

  // Cut causes
  typedef enum logic [2:0] {
    HmCutNone     = 3'd0,
    HmCutPreempt  = 3'd1,
    HmCutOverflow = 3'd2,
    HmCutAntennas = 3'd3,
    HmCutTimeout  = 3'd4,
    HmCutReplay   = 3'd5,
    HmCutRotation = 3'd6
  } hm_cut_cause_e;

  // Interrupt bits
  localparam int unsigned HmIrqWidth = 10;
  localparam int unsigned HmIrqApplied = 0;
  localparam int unsigned HmIrqRejected = 1;
  localparam int unsigned HmIrqAdmitted = 2;
  localparam int unsigned HmIrqMissingLock = 3;
  localparam int unsigned HmIrqFalseAlarm = 4;
  localparam int unsigned HmIrqAbort = 5;
  localparam int unsigned HmIrqAntDrop = 6;
  localparam int unsigned HmIrqOverflow = 7;
  localparam int unsigned HmIrqFallback = 8;
  localparam int unsigned HmIrqDone = 9;

  // Counters
  localparam int unsigned HmCounterWidth = 32;
  localparam int unsigned HmNumCounters = 11 + HmMaxAntennas;
  localparam int unsigned HmCntBursts = 0;
  localparam int unsigned HmCntFalseAlarms = 1;
  localparam int unsigned HmCntMissingLocks = 2;
  localparam int unsigned HmCntAborts = 3;
  localparam int unsigned HmCntDroppedSymbols = 4;
  localparam int unsigned HmCntAntDrops = 5;
  localparam int unsigned HmCntOverflows = 6;
  localparam int unsigned HmCntRejects = 7;
  localparam int unsigned HmCntClips = 8;
  localparam int unsigned HmCntReplayTimeouts = 8 + HmMaxAntennas;
  localparam int unsigned HmCntRotationFails = 9 + HmMaxAntennas;
  localparam int unsigned HmCntChestErrors = 10 + HmMaxAntennas;

  // Largest increment of one counter in one clock
  localparam int unsigned HmIncrementWidth = HmSymCountWidth + 1;

  // Last-burst registers
  localparam int unsigned HmNumLastBurst = 5;

  // Antenna power registers
  localparam int unsigned HmPowerWidth = 16;

  // Timeout widths
  localparam int unsigned HmTimeoutWidth = 24;

  // Clocks added to (n_act + 2) N for the shortest replay timeout
  localparam int unsigned HmReplayLimitMargin = 256;
  localparam int unsigned HmStallWidth = 16;
  localparam int unsigned HmClipWidth = 8;
  localparam int unsigned HmAgcTargetWidth = 16;
  localparam int unsigned HmAgcStepWidth = 4;
  localparam int unsigned HmLockWidth = 16;

  // Free replay store samples reported at admission
  localparam int unsigned HmStoreFreeWidth = 15;

  // Slot reference counts
  localparam int unsigned HmRefWidth = 4;

  // Front-end settings written through APB
  typedef struct packed {
    logic agc_enable;
    logic [HmAgcStepWidth-1:0] agc_step;
    logic [HmAgcTargetWidth-1:0] agc_target;
    logic [HmStallWidth-1:0] stall_timeout;
    logic [HmClipWidth-1:0] clip_limit;
    logic [HmTimeoutWidth-1:0] burst_timeout;
    logic [HmTimeoutWidth-1:0] replay_timeout;
    logic [HmLockWidth-1:0] acq_lock_threshold;
  } hm_ctrl_settings_t;

  // Status word fields collected from the submodules
  typedef struct packed {
    logic commit_busy;
    logic commit_waiting;
    hm_commit_result_e result;
    hm_reason_e reason;
    logic [HmSlotWidth-1:0] active_slot;
    hm_seq_state_e seq_state;
    logic streaming;
    logic [HmMaxAntennas-1:0] ant_dropped;
    logic [HmMaxAntennas-1:0] ant_stalled;
    logic [HmNumSlots-1:0] slot_held;
  } hm_ctrl_status_t;

  // Register words that hold the front-end settings and the shadow
  localparam int unsigned HmNumSettingWords = 5;
  localparam int unsigned HmNumCfgWords = 8;
  localparam int unsigned HmNumShadowWords = HmNumCfgWords + HmMaxPilotPairs;

  typedef logic [HmApbDataWidth-1:0] hm_word_t;
  typedef hm_word_t [HmNumSettingWords-1:0] hm_setting_words_t;
  typedef hm_word_t [HmNumShadowWords-1:0] hm_shadow_words_t;

  // Writable bits of the setting words (AGC, DROP, BURST_TIMEOUT, REPLAY_TIMEOUT, ACQ_LOCK)
  localparam hm_setting_words_t HmSettingMask = '{
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h800F_FFFF
  };

  localparam hm_setting_words_t HmSettingReset = '{
      32'h0000_4000,
      32'h0001_0000,
      32'h0001_0000,
      32'h0008_0100,
      32'h8001_1000
  };

  // Writable bits of the configuration words, pilot words last
  function automatic hm_word_t hm_shadow_mask(input int unsigned index);
    case (index)
      0: return 32'h0000_00FF;
      1: return 32'h03FF_000F;
      2: return 32'h0000_0F7F;
      3: return 32'h001F_03FF;
      4: return 32'h0F07_0107;
      5: return 32'h0000_03FF;
      6: return 32'h0000_FF1F;
      7: return 32'h0000_FFFF;
      default: return 32'h0000_07FF;
    endcase
  endfunction

  // Default configuration words, the shadow and every slot after reset
  function automatic hm_shadow_words_t hm_shadow_reset(input int unsigned num_antennas);
    hm_shadow_words_t words;
    words = '0;
    words[0] = 32'h0000_0000;
    words[1] = 32'h0010_0007;
    words[2] = 32'h0000_0004 | (hm_word_t'((1 << num_antennas) - 1) << 8);
    words[3] = 32'h0004_0034;
    words[4] = 32'h0403_0001;
    words[5] = 32'h0000_0010;
    words[6] = 32'h0000_1010;
    words[7] = 32'h0000_4000;
    words[HmNumCfgWords+0] = 32'h0000_07D5;
    words[HmNumCfgWords+1] = 32'h0000_07F1;
    words[HmNumCfgWords+2] = 32'h0000_000E;
    words[HmNumCfgWords+3] = 32'h0000_002A;
    return words;
  endfunction

  // Field layout of the configuration words
  function automatic hm_cfg_t hm_shadow_cfg(input hm_shadow_words_t words);
    hm_cfg_t cfg;
    cfg.tag = words[0][HmTagWidth-1:0];
    cfg.fft_log2 = words[1][HmFftLog2Width-1:0];
    cfg.cp_len = words[1][16+:HmCpWidth];
    cfg.sample_period = words[2][HmPeriodWidth-1:0];
    cfg.ant_mask = words[2][8+:HmMaxAntennas];
    cfg.occ_half = words[3][HmHalfWidthWidth-1:0];
    cfg.pilot_pairs = words[3][16+:HmPilotCountWidth];
    cfg.modulation = hm_mod_e'(words[4][2:0]);
    cfg.block_mode = words[4][8];
    cfg.smooth_span = words[4][18:16];
    cfg.track_period = words[4][24+:HmTrackPeriodWidth];
    cfg.num_symbols = words[5][HmSymCountWidth-1:0];
    cfg.acq_window = words[6][HmWindowWidth-1:0];
    cfg.det_plateau = words[6][8+:HmPlateauWidth];
    cfg.det_threshold = words[7][HmThresholdWidth-1:0];
    for (int i = 0; i < HmMaxPilotPairs; i++) begin
      cfg.pilot_bin[i] = words[HmNumCfgWords+i][HmBinWidth-1:0];
    end
    return cfg;
  endfunction

  // Field layout of the setting words
  function automatic hm_ctrl_settings_t hm_settings(input hm_setting_words_t words);
    hm_ctrl_settings_t settings;
    settings.agc_target = words[0][HmAgcTargetWidth-1:0];
    settings.agc_step = words[0][16+:HmAgcStepWidth];
    settings.agc_enable = words[0][31];
    settings.stall_timeout = words[1][HmStallWidth-1:0];
    settings.clip_limit = words[1][16+:HmClipWidth];
    settings.burst_timeout = words[2][HmTimeoutWidth-1:0];
    settings.replay_timeout = words[3][HmTimeoutWidth-1:0];
    settings.acq_lock_threshold = words[4][HmLockWidth-1:0];
    return settings;
  endfunction

endpackage
