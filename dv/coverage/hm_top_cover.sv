// Top-level cover points

module hm_top_cover
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    localparam int unsigned Antennas = Build.num_antennas,
    localparam int unsigned NeedWidth = HmSymCountWidth + HmMaxFftLog2 + 3,
    localparam int unsigned StoreFreeWidth = HmReplayFreeWidth
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // Ports of hm_top
    input logic m_llr_tvalid,
    input logic m_llr_tready,
    input logic m_llr_tlast,
    input logic psel,
    input logic penable,
    input logic pready,

    // Unit ports inside hm_top
    input hm_cfg_slots_t                      cfg_slots,
    input logic          [   HmSlotWidth-1:0] acq_slot,
    input logic                               burst_active,
    input logic                               burst_valid,
    input hm_burst_t                          burst,
    input logic                               cut_valid,
    input logic                               cand_valid,
    input logic                               fine_valid,
    input hm_fine_t                           fine,
    input logic          [      Antennas-1:0] clip_event,
    input logic          [      Antennas-1:0] ant_stalled,
    input logic          [      Antennas-1:0] ant_dropped,
    input logic          [StoreFreeWidth-1:0] store_free,

    // Control unit internals
    input logic                           commit,
    input logic          [HmIrqWidth-1:0] irq_events,
    input hm_cut_cause_e                  cut_cause,
    input logic                           validate_done,
    input hm_reason_e                     validate_reason,
    input hm_seq_state_e                  seq_state,
    input logic                           admit,
    input logic                           front_block,
    input logic          [ NeedWidth-1:0] front_need
);

  localparam int unsigned LongStall = 3000;
  localparam int unsigned StallCountWidth = 12;

  // Configuration of the admitted burst
  hm_cfg_t burst_cfg;
  logic [HmMaxFftLog2:0] burst_size;

  assign burst_cfg  = cfg_slots[burst.slot];
  assign burst_size = (HmMaxFftLog2 + 1)'(1) << burst_cfg.fft_log2;

  covergroup cg_burst @(posedge clk iff (rst_n && burst_valid));
    cp_fft_log2: coverpoint burst_cfg.fft_log2 {
      bins n128 = {7}; bins n256 = {8}; bins n512 = {9}; bins n1024 = {10}; bins n2048 = {11};
    }
    cp_modulation: coverpoint burst_cfg.modulation {
      bins bpsk = {HmModBpsk};
      bins qpsk = {HmModQpsk};
      bins qam16 = {HmModQam16};
      bins qam64 = {HmModQam64};
      bins qam256 = {HmModQam256};
    }
    cp_mode: coverpoint burst_cfg.block_mode {bins successive = {0}; bins block = {1};}
    cp_prefix: coverpoint {
      burst_cfg.cp_len == HmCpWidth'(burst_size >> 4),
      burst_cfg.cp_len == HmCpWidth'(burst_size >> 2)
    } {
      bins shortest = {2'b10}; bins between = {2'b00}; bins longest = {2'b01};
    }
    cp_track_period: coverpoint burst_cfg.track_period {
      bins m2 = {2};
      bins m3 = {3};
      bins m4 = {4};
      bins m5 = {5};
      bins m6 = {6};
      bins m7 = {7};
      bins m8 = {8};
    }
    cp_fallback: coverpoint {burst_cfg.block_mode, burst.fallback} {
      bins stored = {2'b10}; bins fell_back = {2'b11};
    }
    x_size_modulation_mode: cross cp_fft_log2, cp_modulation, cp_mode;
  endgroup

  cg_burst burst_cover = new();

  // Abort causes
  covergroup cg_cut @(posedge clk iff (rst_n && cut_valid));
    cp_cause: coverpoint cut_cause {
      bins preempt = {HmCutPreempt};
      bins overflow = {HmCutOverflow};
      bins antennas = {HmCutAntennas};
      bins timeout = {HmCutTimeout};
      bins replay = {HmCutReplay};
    }
  endgroup

  cg_cut cut_cover = new();

  // Validator reason codes
  covergroup cg_reason @(posedge clk iff (rst_n && validate_done));
    cp_reason: coverpoint validate_reason {
      bins none = {HmReasonNone};
      bins fft_size = {HmReasonFftSize};
      bins prefix = {HmReasonPrefix};
      bins period = {HmReasonPeriod};
      bins ant_mask = {HmReasonAntMask};
      bins fft_slots = {HmReasonFftSlots};
      bins occ_half = {HmReasonOccHalf};
      bins pilot_count = {HmReasonPilotCount};
      bins pilot_range = {HmReasonPilotRange};
      bins pilot_overlap = {HmReasonPilotOverlap};
      bins pilot_span = {HmReasonPilotSpan};
      bins modulation = {HmReasonModulation};
      bins symbols = {HmReasonSymbols};
      bins track_period = {HmReasonTrackPeriod};
      bins smooth_span = {HmReasonSmoothSpan};
      bins acq_window = {HmReasonAcqWindow};
      bins replay_fit = {HmReasonReplayFit};
      bins replay_slot = {HmReasonReplaySlot};
    }
  endgroup

  cg_reason reason_cover = new();

  // Interrupt causes
  c_irq_applied :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqApplied]);
  c_irq_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqRejected]);
  c_irq_admitted :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqAdmitted]);
  c_irq_missing_lock :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqMissingLock]);
  c_irq_false_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqFalseAlarm]);
  c_irq_abort :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqAbort]);
  c_irq_ant_drop :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqAntDrop]);
  c_irq_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqOverflow]);
  c_irq_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqFallback]);
  c_irq_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[HmIrqDone]);

  // Offsets midway between grid points and at the edge of the range
  logic [HmFftLog2Width-1:0] acq_log2;
  logic [HmFreqWidth-1:0] grid_step;
  logic [HmFreqWidth-1:0] grid_residue;
  logic [HmFreqWidth-1:0] freq_magnitude;
  logic [HmFreqWidth-1:0] edge_limit;

  assign acq_log2 = cfg_slots[acq_slot].fft_log2;
  assign grid_step = HmFreqWidth'(1) << (HmFreqWidth - 1 - 32'(acq_log2));
  assign grid_residue = fine.freq & (grid_step - 1'b1);
  assign freq_magnitude = fine.freq[HmFreqWidth-1] ? -fine.freq : fine.freq;
  assign edge_limit = (HmFreqWidth'(1) << (HmFreqWidth - 2)) - (grid_step << 1);

  c_offset_midway :
  cover property (@(posedge clk) disable iff (!rst_n)
    fine_valid && fine.in_range
    && (grid_residue >= (grid_step >> 1) - (grid_step >> 3))
    && (grid_residue <= (grid_step >> 1) + (grid_step >> 3)));
  c_offset_positive_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
    fine_valid && fine.in_range && !fine.freq[HmFreqWidth-1] && freq_magnitude >= edge_limit);
  c_offset_negative_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
    fine_valid && fine.in_range && fine.freq[HmFreqWidth-1] && freq_magnitude >= edge_limit);

  // Commits next to a candidate
  c_commit_before_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) commit ##1 cand_valid);
  c_commit_with_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) commit && cand_valid);

  // New candidate while a training block is still in acquisition
  c_training_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
    cand_valid && (seq_state == HmSeqAcquire || seq_state == HmSeqFine));

  // Replay store fill at admission
  c_store_exactly_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    admit && front_block && front_need == NeedWidth'(store_free));

  // Every need and the free store are multiples of HmReplayMinFrame samples, so one sample over
  // cannot occur at hm_top. Cover the smallest overshoot that can, one frame.
  c_store_one_over :
  cover property (@(posedge clk) disable iff (!rst_n)
    admit && front_block && front_need == NeedWidth'(store_free) + NeedWidth'(HmReplayMinFrame));

  // Clipping and stalls on one antenna
  c_clip_one_antenna :
  cover property (@(posedge clk) disable iff (!rst_n) burst_active && $onehot(clip_event));
  c_drop_clip :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|ant_dropped) && !(|ant_stalled));
  c_drop_stall :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|ant_dropped) && |ant_stalled);

  // Output backpressure
  logic [StallCountWidth-1:0] stall_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= '0;
    end else if (!m_llr_tvalid || m_llr_tready) begin
      stall_count <= '0;
    end else if (stall_count != '1) begin
      stall_count <= stall_count + 1'b1;
    end
  end

  c_output_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_llr_tvalid && !m_llr_tready);
  c_output_long_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall_count == StallCountWidth'(LongStall));

  // Resets in mid-traffic
  logic traffic;
  logic traffic_q;
  logic in_record;
  logic in_record_q;
  logic rst_n_q;
  logic presetn_q;
  logic pready_q;
  logic rst_n_seen;
  logic presetn_seen;

  assign traffic = burst_active || m_llr_tvalid;

  // Track the open record from the reset-gated output handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record <= 1'b0;
    end else if (m_llr_tvalid && m_llr_tready) begin
      in_record <= !m_llr_tlast;
    end
  end

  // Start the edge detectors low, because a spurious first-clock edge would count as a hit
  initial begin
    traffic_q = 1'b0;
    in_record_q = 1'b0;
    rst_n_q = 1'b0;
    presetn_q = 1'b0;
    pready_q = 1'b0;
    rst_n_seen = 1'b0;
    presetn_seen = 1'b0;
  end

  always @(posedge clk) begin
    traffic_q <= traffic;
    in_record_q <= in_record;
    rst_n_q <= rst_n;
    presetn_q <= presetn;
    pready_q <= pready;
  end

  // Note which reset held the APB slave, until its first ready cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      rst_n_seen <= 1'b1;
    end else if (pready) begin
      rst_n_seen <= 1'b0;
    end
    if (!presetn) begin
      presetn_seen <= 1'b1;
    end else if (pready) begin
      presetn_seen <= 1'b0;
    end
  end

  c_rst_n_mid_traffic :
  cover property (@(posedge clk) rst_n_q && !rst_n && traffic_q);
  c_presetn_mid_traffic :
  cover property (@(posedge clk) presetn_q && !presetn && traffic_q);
  c_record_cut_by_rst_n :
  cover property (@(posedge clk) rst_n_q && !rst_n && in_record_q);
  // A reset ends in the first cycle with pready high, once its release is synchronized
  c_apb_after_rst_n :
  cover property (@(posedge clk)
    !pready_q && pready && psel && !penable && rst_n_seen && !presetn_seen);
  c_apb_after_presetn :
  cover property (@(posedge clk)
    !pready_q && pready && psel && !penable && presetn_seen && !rst_n_seen);

endmodule
