// Control unit package

package hm_ctrl_pkg;

  import hm_pkg::*;

  // APB geometry
  localparam int unsigned HmApbAddrWidth = 12;
  localparam int unsigned HmApbDataWidth = 32;
  localparam int unsigned HmApbStrbWidth = HmApbDataWidth / 8;

  // Register offsets
  localparam logic [HmApbAddrWidth-1:0] HmRegId = 12'h000;
  localparam logic [HmApbAddrWidth-1:0] HmRegBuild = 12'h004;
  localparam logic [HmApbAddrWidth-1:0] HmRegCtrl = 12'h008;
  localparam logic [HmApbAddrWidth-1:0] HmRegStatus = 12'h00C;
  localparam logic [HmApbAddrWidth-1:0] HmRegIrqStatus = 12'h010;
  localparam logic [HmApbAddrWidth-1:0] HmRegIrqEnable = 12'h014;
  localparam logic [HmApbAddrWidth-1:0] HmRegAgc = 12'h020;
  localparam logic [HmApbAddrWidth-1:0] HmRegDrop = 12'h024;
  localparam logic [HmApbAddrWidth-1:0] HmRegBurstTimeout = 12'h028;
  localparam logic [HmApbAddrWidth-1:0] HmRegReplayTimeout = 12'h02C;
  localparam logic [HmApbAddrWidth-1:0] HmRegAcqLock = 12'h030;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgTag = 12'h040;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgFft = 12'h044;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgAnt = 12'h048;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgBand = 12'h04C;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgMod = 12'h050;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgSymbols = 12'h054;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgAcq = 12'h058;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgDet = 12'h05C;
  localparam logic [HmApbAddrWidth-1:0] HmRegCfgPilot = 12'h080;
  localparam logic [HmApbAddrWidth-1:0] HmRegCounter = 12'h100;
  localparam logic [HmApbAddrWidth-1:0] HmRegLastBurst = 12'h140;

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
    HmReasonBusy         = 5'd18
  } hm_reason_e;

  // Number of validator rules, codes 1 to HmNumRules
  localparam int unsigned HmNumRules = 17;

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
    HmCutTimeout  = 3'd4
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
  localparam int unsigned HmNumCounters = 8;
  localparam int unsigned HmCntBursts = 0;
  localparam int unsigned HmCntFalseAlarms = 1;
  localparam int unsigned HmCntMissingLocks = 2;
  localparam int unsigned HmCntAborts = 3;
  localparam int unsigned HmCntDroppedSymbols = 4;
  localparam int unsigned HmCntAntDrops = 5;
  localparam int unsigned HmCntOverflows = 6;
  localparam int unsigned HmCntRejects = 7;

  // Largest increment of one counter in one clock
  localparam int unsigned HmIncrementWidth = HmSymCountWidth + 1;

  // Last-burst registers
  localparam int unsigned HmNumLastBurst = 5;

  // Timeout widths
  localparam int unsigned HmTimeoutWidth = 24;
  localparam int unsigned HmStallWidth = 16;
  localparam int unsigned HmClipWidth = 8;
  localparam int unsigned HmAgcTargetWidth = 16;
  localparam int unsigned HmAgcStepWidth = 4;
  localparam int unsigned HmLockWidth = 16;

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

  localparam hm_ctrl_settings_t HmSettingsReset = '{
      agc_enable: 1'b1,
      agc_step: 4'd1,
      agc_target: 16'h1000,
      stall_timeout: 16'd256,
      clip_limit: 8'd8,
      burst_timeout: 24'd65536,
      replay_timeout: 24'd65536,
      acq_lock_threshold: 16'h4000
  };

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

  // Default configuration, every slot and the shadow after reset
  function automatic hm_cfg_t hm_ctrl_default_cfg(input int unsigned num_antennas);
    hm_cfg_t cfg;
    cfg = '0;
    cfg.tag = '0;
    cfg.fft_log2 = HmFftLog2Width'(7);
    cfg.cp_len = HmCpWidth'(16);
    cfg.sample_period = HmPeriodWidth'(4);
    cfg.ant_mask = HmMaxAntennas'((1 << num_antennas) - 1);
    cfg.occ_half = HmHalfWidthWidth'(52);
    cfg.pilot_pairs = HmPilotCountWidth'(4);
    cfg.pilot_bin[0] = HmBinWidth'(-43);
    cfg.pilot_bin[1] = HmBinWidth'(-15);
    cfg.pilot_bin[2] = HmBinWidth'(14);
    cfg.pilot_bin[3] = HmBinWidth'(42);
    cfg.modulation = HmModQpsk;
    cfg.num_symbols = HmSymCountWidth'(16);
    cfg.track_period = HmTrackPeriodWidth'(4);
    cfg.block_mode = 1'b0;
    cfg.smooth_span = 3'd3;
    cfg.acq_window = HmWindowWidth'(16);
    cfg.det_threshold = HmThresholdWidth'(16'h4000);
    cfg.det_plateau = HmPlateauWidth'(32);
    return cfg;
  endfunction

endpackage
