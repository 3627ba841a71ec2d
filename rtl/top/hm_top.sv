// Haramosh-OFDMRX top level

module hm_top
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildDefault
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // Antenna streams
    input  logic [Build.num_antennas-1:0]       s_ant_tvalid,
    output logic [Build.num_antennas-1:0]       s_ant_tready,
    input  logic [Build.num_antennas-1:0][23:0] s_ant_tdata,

    // RF gain code
    output logic [HmAgcWidth-1:0] agc_gain,

    // LLR stream
    output logic                      m_llr_tvalid,
    input  logic                      m_llr_tready,
    output logic [HmOutDataWidth-1:0] m_llr_tdata,
    output logic                      m_llr_tuser,
    output logic                      m_llr_tlast,

    // Register port
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  localparam int unsigned Antennas = Build.num_antennas;
  localparam int unsigned StoreFreeWidth = HmReplayFreeWidth;

  // Port handshakes ahead of the reset gating
  logic [Antennas-1:0] ingress_tready;
  logic                demap_tvalid;

  // Gate the handshakes with rst_n itself, so that they are low from the
  // first instant of a reset and not only once the flops behind them clear.
  assign s_ant_tready = ingress_tready & {Antennas{rst_n}};
  assign m_llr_tvalid = demap_tvalid & rst_n;

  // Reset release
  logic rst_core_n;

  hm_reset_sync #(
      .SyncAssert(1'b0)
  ) u_rst_core (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_core_n)
  );

  // Configuration and control
  hm_cfg_slots_t                                                               cfg_slots;
  logic           [     HmSlotWidth-1:0]                                       active_slot;
  logic           [     HmSlotWidth-1:0]                                       acq_slot;
  logic                                                                        burst_active;
  logic                                                                        burst_start;
  logic                                                                        det_restart;

  // Front end
  logic                                                                        smp_valid;
  hm_sample_t                                                                  smp;
  logic           [        Antennas-1:0]                                       ant_stalled;
  logic           [        Antennas-1:0]                                       ant_late;
  logic           [        Antennas-1:0]                                       ant_dropped;
  logic           [        Antennas-1:0][     HmTimeWidth-1:0]                 drop_time;
  logic           [        Antennas-1:0]                                       drop_whole;
  logic           [   HmMaxAntennas-1:0][     HmTimeWidth-1:0]                 fft_drop_time;
  logic           [        Antennas-1:0]                                       frame_drop;
  logic           [        Antennas-1:0]                                       clip_event;
  logic           [        Antennas-1:0][              15:0]                   ant_power;
  logic                                                                        cand_valid;
  hm_candidate_t                                                               cand;
  logic                                                                        false_alarm;
  logic                                                                        armed;
  logic                                                                        acq_valid;
  hm_acq_result_t                                                              acq_result;
  logic                                                                        fine_valid;
  hm_fine_t                                                                    fine;

  // Frames
  logic                                                                        burst_valid;
  hm_burst_t                                                                   burst;
  logic                                                                        cut_valid;
  hm_cut_t                                                                     cut;
  logic           [     HmSlotWidth-1:0]                                       cut_slot;
  logic                                                                        cut_ignored;
  logic                                                                        req_valid;
  logic                                                                        req_ready;
  hm_frame_req_t                                                               req;
  logic                                                                        ring_req_valid;
  logic                                                                        ring_req_ready;
  logic                                                                        ring_beat_valid;
  hm_frame_beat_t                                                              ring_beat;
  logic                                                                        ring_desc_valid;
  hm_desc_t                                                                    ring_desc;
  logic           [     HmTimeWidth-1:0]                                       now_time;
  logic                                                                        overflow;
  hm_desc_t                                                                    overflow_desc;
  logic                                                                        beat_valid;
  hm_frame_beat_t                                                              beat;
  logic                                                                        beat_desc_valid;
  hm_desc_t                                                                    beat_desc;
  logic                                                                        rot_valid;
  hm_rot_beat_t                                                                rot;
  logic                                                                        rot_desc_valid;
  hm_desc_t                                                                    rot_desc;
  logic                                                                        bin_valid;
  hm_bin_t                                                                     bin;
  logic                                                                        bin_desc_valid;
  hm_desc_t                                                                    bin_desc;
  logic                                                                        final_desc_valid;
  hm_desc_t                                                                    final_desc;
  logic                                                                        credit;
  logic                                                                        credit_replay;
  logic                                                                        window_shift_valid;
  hm_window_shift_t                                                            window_shift;

  // Replay store
  logic           [  StoreFreeWidth-1:0]                                       store_free;
  logic                                                                        replay_pending;
  logic                                                                        replay_offer_valid;
  hm_frame_req_t                                                               replay_offer;
  logic                                                                        replay_req_valid;
  logic                                                                        replay_req_ready;
  logic                                                                        replay_beat_valid;
  hm_frame_beat_t                                                              replay_beat;
  logic                                                                        replay_desc_valid;
  hm_desc_t                                                                    replay_desc;
  logic                                                                        replay_abort_valid;
  hm_replay_abort_t                                                            replay_abort;

  // Back end
  logic           [                 1:0]                                       bank_valid;
  logic           [                 1:0]                                       bank_ready;
  logic           [                 1:0]                                       bank_replay;
  logic           [                 1:0][HmBurstIdWidth-1:0]                   bank_burst;
  logic           [                 1:0][      Antennas-1:0][HmNoiseWidth-1:0] noise_var;
  logic           [                 1:0]                                       bank_release;
  logic                                                                        ch_rd_valid;
  logic                                                                        ch_rd_bank;
  logic           [      HmBinWidth-1:0]                                       ch_rd_bin;
  logic           [        Antennas-1:0][ 2*HmChanWidth-1:0]                   ch_rd_data;
  logic                                                                        pilot_valid;
  hm_pilot_t                                                                   pilot;
  logic                                                                        pilot_desc_valid;
  hm_desc_t                                                                    pilot_desc;
  logic                                                                        corr_valid;
  hm_track_corr_t                                                              corr;
  logic                                                                        upd_valid;
  hm_nco_update_t                                                              upd;
  logic                                                                        rec_valid;
  logic                                                                        rec_ready;
  hm_eq_rec_t                                                                  rec;
  logic                                                                        burst_done;
  logic           [  HmBurstIdWidth-1:0]                                       burst_done_id;
  logic           [     HmSlotWidth-1:0]                                       burst_done_slot;
  logic           [      HmSnrWidth-1:0]                                       burst_done_snr;

  logic           [        Antennas-1:0]                                       fine_pair_valid;
  hm_pair_t       [        Antennas-1:0]                                       fine_pair;
  logic                                                                        fine_abort;
  logic           [                 1:0][      Antennas-1:0][  HmExpWidth-1:0] bank_exp;
  logic                                                                        rotation_fail_valid;
  logic           [  HmBurstIdWidth-1:0]                                       rotation_fail_burst;
  logic                                                                        chest_error;

  // Unit status that no register or unit reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                        acq_busy;
  logic                                                                        now_valid;
  logic                                                                        fft_idle;
  logic                                                                        burst_done_replay;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [                 3:0]                                       agc_step;
  logic                                                                        agc_enable;
  logic           [                15:0]                                       agc_target;
  logic           [                15:0]                                       stall_timeout;
  logic           [                 7:0]                                       clip_limit;
  logic           [HmThresholdWidth-1:0]                                       acq_lock_threshold;
  logic           [                23:0]                                       replay_timeout;
  logic                                                                        bank_free;

  // Registers, configuration and burst sequencer
  hm_ctrl #(
      .Build(Build)
  ) u_ctrl (
      .clk_i                 (clk),
      .rst_ni                (rst_core_n),
      .presetn_i             (presetn),
      .psel_i                (psel),
      .penable_i             (penable),
      .pwrite_i              (pwrite),
      .paddr_i               (paddr),
      .pwdata_i              (pwdata),
      .pstrb_i               (pstrb),
      .pprot_i               (pprot),
      .prdata_o              (prdata),
      .pready_o              (pready),
      .pslverr_o             (pslverr),
      .irq_o                 (irq),
      .cfg_slots_o           (cfg_slots),
      .active_slot_o         (active_slot),
      .det_restart_o         (det_restart),
      .agc_enable_o          (agc_enable),
      .agc_target_o          (agc_target),
      .agc_step_o            (agc_step),
      .stall_timeout_o       (stall_timeout),
      .clip_limit_o          (clip_limit),
      .acq_lock_threshold_o  (acq_lock_threshold),
      .replay_timeout_o      (replay_timeout),
      .sample_valid_i        (smp_valid),
      .sample_i              (smp),
      .cand_valid_i          (cand_valid),
      .cand_i                (cand),
      .false_alarm_i         (false_alarm),
      .armed_i               (armed),
      .acq_valid_i           (acq_valid),
      .acq_i                 (acq_result),
      .fine_valid_i          (fine_valid),
      .fine_i                (fine),
      .burst_valid_o         (burst_valid),
      .burst_o               (burst),
      .cut_valid_o           (cut_valid),
      .cut_o                 (cut),
      .cut_slot_o            (cut_slot),
      .cut_ignored_i         (cut_ignored),
      .burst_active_o        (burst_active),
      .burst_start_o         (burst_start),
      .burst_done_i          (burst_done),
      .done_burst_id_i       (burst_done_id),
      .done_slot_i           (burst_done_slot),
      .done_snr_i            (burst_done_snr),
      .overflow_i            (overflow),
      .overflow_desc_i       (overflow_desc),
      .ant_dropped_i         (ant_dropped),
      .ant_late_i            (ant_late),
      .frame_drop_o          (frame_drop),
      .frame_req_valid_i     (req_valid),
      .frame_req_ready_i     (req_ready),
      .frame_req_i           (req),
      .ant_stalled_i         (ant_stalled),
      .clip_event_i          (clip_event),
      .ant_power_i           (ant_power),
      .replay_pending_i      (replay_pending),
      .store_free_i          (store_free),
      .replay_abort_valid_i  (replay_abort_valid),
      .replay_abort_burst_i  (replay_abort.burst_id),
      .replay_abort_slot_i   (replay_abort.slot),
      .replay_abort_last_i   (replay_abort.last_valid),
      .replay_abort_none_i   (replay_abort.none_valid),
      .replay_abort_dropped_i(replay_abort.dropped),
      .rotation_fail_valid_i (rotation_fail_valid),
      .rotation_fail_burst_i (rotation_fail_burst),
      .chest_error_i         (chest_error)
  );

  // Acquisition and fine estimate use the slot that is active while a candidate exists
  assign acq_slot = active_slot;

  // Antenna streams
  hm_ingress #(
      .Build(Build)
  ) u_ingress (
      .clk_i          (clk),
      .rst_ni         (rst_core_n),
      .cfg_slots_i    (cfg_slots),
      .active_slot_i  (active_slot),
      .s_tvalid_i     (s_ant_tvalid),
      .s_tready_o     (ingress_tready),
      .s_tdata_i      (s_ant_tdata),
      .burst_active_i (burst_active),
      .burst_start_i  (burst_start),
      .stall_timeout_i(stall_timeout),
      .clip_limit_i   (12'(clip_limit)),
      .agc_enable_i   (agc_enable),
      .agc_target_i   (agc_target),
      .agc_step_i     (agc_step),
      .smp_valid_o    (smp_valid),
      .smp_o          (smp),
      .agc_gain_o     (agc_gain),
      .ant_late_o     (ant_late),
      .ant_stalled_o  (ant_stalled),
      .ant_dropped_o  (ant_dropped),
      .drop_time_o    (drop_time),
      .drop_whole_o   (drop_whole),
      .clip_event_o   (clip_event),
      .power_o        (ant_power)
  );

  // Burst detection
  hm_detect #(
      .Build(Build)
  ) u_detect (
      .clk_i        (clk),
      .rst_ni       (rst_core_n),
      .cfg_slots_i  (cfg_slots),
      .active_slot_i(active_slot),
      .det_restart_i(det_restart),
      .smp_valid_i  (smp_valid),
      .smp_i        (smp),
      .cand_valid_o (cand_valid),
      .cand_o       (cand),
      .false_alarm_o(false_alarm),
      .armed_o      (armed)
  );

  // Acquisition, capture ring and input ring
  hm_acq #(
      .Build(Build)
  ) u_acq (
      .clk_i               (clk),
      .rst_ni              (rst_core_n),
      .cfg_slots_i         (cfg_slots),
      .acq_slot_i          (acq_slot),
      .acq_lock_threshold_i(acq_lock_threshold),
      .sample_valid_i      (smp_valid),
      .sample_i            (smp),
      .cand_valid_i        (cand_valid),
      .cand_i              (cand),
      .acq_valid_o         (acq_valid),
      .acq_o               (acq_result),
      .acq_busy_o          (acq_busy),
      .pair_valid_o        (fine_pair_valid),
      .pair_o              (fine_pair),
      .fine_abort_o        (fine_abort),
      .req_valid_i         (ring_req_valid),
      .req_ready_o         (ring_req_ready),
      .req_i               (req),
      .cut_valid_i         (cut_valid),
      .cut_i               (cut),
      .beat_valid_o        (ring_beat_valid),
      .beat_o              (ring_beat),
      .desc_valid_o        (ring_desc_valid),
      .desc_o              (ring_desc),
      .overflow_o          (overflow),
      .overflow_desc_o     (overflow_desc),
      .now_time_o          (now_time),
      .now_valid_o         (now_valid)
  );

  // Fine offset estimate
  hm_fine #(
      .Build(Build)
  ) u_fine (
      .clk_i       (clk),
      .rst_ni      (rst_core_n),
      .cfg_slots_i (cfg_slots),
      .fine_slot_i (acq_slot),
      .acq_valid_i (acq_valid),
      .acq_i       (acq_result),
      .pair_valid_i(fine_pair_valid),
      .pair_i      (fine_pair),
      .abort_i     (fine_abort),
      .fine_valid_o(fine_valid),
      .fine_o      (fine)
  );

  // Block-processing store
  hm_replay #(
      .Build  (Build),
      .burst_t(hm_burst_t),
      .cut_t  (hm_cut_t),
      .req_t  (hm_frame_req_t),
      .beat_t (hm_frame_beat_t),
      .desc_t (hm_desc_t),
      .abort_t(hm_replay_abort_t)
  ) u_replay (
      .clk_i            (clk),
      .rst_ni           (rst_core_n),
      .cfg_slots_i      (cfg_slots),
      .replay_timeout_i (replay_timeout),
      .burst_valid_i    (burst_valid),
      .burst_i          (burst),
      .cut_valid_i      (cut_valid),
      .cut_i            (cut),
      .live_beat_valid_i(ring_beat_valid),
      .live_beat_i      (ring_beat),
      .live_desc_valid_i(ring_desc_valid),
      .live_desc_i      (ring_desc),
      .final_valid_i    (final_desc_valid),
      .final_i          (final_desc),
      .store_free_o     (store_free),
      .replay_pending_o (replay_pending),
      .offer_valid_o    (replay_offer_valid),
      .offer_o          (replay_offer),
      .req_valid_i      (replay_req_valid),
      .req_ready_o      (replay_req_ready),
      .req_i            (req),
      .beat_valid_o     (replay_beat_valid),
      .beat_o           (replay_beat),
      .desc_valid_o     (replay_desc_valid),
      .desc_o           (replay_desc),
      .abort_valid_o    (replay_abort_valid),
      .abort_o          (replay_abort)
  );

  // Route each request to its source, and take it only when both are ready
  assign ring_req_valid = req_valid && !req.replay && replay_req_ready;
  assign replay_req_valid = req_valid && req.replay && ring_req_ready;
  assign req_ready = ring_req_ready && replay_req_ready;

  // Join the ring and replay beats
  assign beat_valid = ring_beat_valid || replay_beat_valid;
  assign beat = ring_beat_valid ? ring_beat : replay_beat;
  assign beat_desc_valid = ring_desc_valid || replay_desc_valid;
  assign beat_desc = ring_desc_valid ? ring_desc : replay_desc;

  // Derotator
  hm_nco #(
      .Build(Build)
  ) u_nco (
      .clk_i       (clk),
      .rst_ni      (rst_core_n),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .desc_valid_i(beat_desc_valid),
      .desc_i      (beat_desc),
      .upd_valid_i (upd_valid),
      .upd_i       (upd),
      .rot_valid_o (rot_valid),
      .rot_o       (rot),
      .desc_valid_o(rot_desc_valid),
      .desc_o      (rot_desc)
  );

  // Widen the drop vectors to the scheduler's antenna count
  always_comb begin
    fft_drop_time = '0;
    for (int unsigned a = 0; a < Antennas; a++) begin
      fft_drop_time[a] = drop_time[a];
    end
  end

  // Frame scheduler and transform
  hm_fft #(
      .Build(Build)
  ) u_fft (
      .clk_i               (clk),
      .rst_ni              (rst_core_n),
      .cfg_slots_i         (cfg_slots),
      .burst_valid_i       (burst_valid),
      .burst_i             (burst),
      .cut_valid_i         (cut_valid),
      .cut_i               (cut),
      .now_time_i          (now_time),
      .ant_dropped_i       (HmMaxAntennas'(frame_drop)),
      .drop_i              (HmMaxAntennas'(ant_dropped)),
      .drop_time_i         (fft_drop_time),
      .drop_whole_i        (HmMaxAntennas'(drop_whole)),
      .credit_i            (credit),
      .credit_replay_i     (credit_replay),
      .shift_valid_i       (window_shift_valid),
      .shift_i             (window_shift),
      .chest_bank_valid_i  (bank_valid),
      .chest_bank_ready_i  (bank_ready),
      .chest_bank_burst_i  (bank_burst),
      .chest_bank_replay_i (bank_replay),
      .chest_bank_free_i   (bank_free),
      .replay_offer_valid_i(replay_offer_valid),
      .replay_offer_i      (replay_offer),
      .req_valid_o         (req_valid),
      .req_ready_i         (req_ready),
      .req_o               (req),
      .rot_valid_i         (rot_valid),
      .rot_i               (rot),
      .desc_valid_i        (rot_desc_valid),
      .desc_i              (rot_desc),
      .bin_valid_o         (bin_valid),
      .bin_o               (bin),
      .desc_valid_o        (bin_desc_valid),
      .desc_o              (bin_desc),
      .final_valid_o       (final_desc_valid),
      .final_o             (final_desc),
      .idle_o              (fft_idle)
  );

  // Channel estimate
  hm_chest #(
      .Build(Build)
  ) u_chest (
      .clk_i         (clk),
      .rst_ni        (rst_core_n),
      .cfg_slots_i   (cfg_slots),
      .bin_valid_i   (bin_valid),
      .bin_i         (bin),
      .desc_valid_i  (bin_desc_valid),
      .desc_i        (bin_desc),
      .cut_valid_i   (cut_valid),
      .cut_i         (cut),
      .bank_release_i(bank_release),
      .bank_free_o   (bank_free),
      .bank_valid_o  (bank_valid),
      .bank_ready_o  (bank_ready),
      .bank_burst_o  (bank_burst),
      .bank_replay_o (bank_replay),
      .bank_exp_o    (bank_exp),
      .noise_var_o   (noise_var),
      .ch_rd_valid_i (ch_rd_valid),
      .ch_rd_bank_i  (ch_rd_bank),
      .ch_rd_bin_i   (ch_rd_bin),
      .ch_rd_data_o  (ch_rd_data),
      .check_fail_o  (rotation_fail_valid),
      .check_burst_o (rotation_fail_burst),
      .error_o       (chest_error)
  );

  // Combining and equalization
  hm_eq #(
      .Build(Build)
  ) u_eq (
      .clk_i              (clk),
      .rst_ni             (rst_core_n),
      .cfg_slots_i        (cfg_slots),
      .cut_slot_i         (cut_slot),
      .bin_valid_i        (bin_valid),
      .bin_i              (bin),
      .desc_valid_i       (bin_desc_valid),
      .desc_i             (bin_desc),
      .bank_valid_i       (bank_valid),
      .bank_ready_i       (bank_ready),
      .bank_burst_i       (bank_burst),
      .bank_replay_i      (bank_replay),
      .bank_exp_i         (bank_exp),
      .noise_var_i        (noise_var),
      .bank_release_o     (bank_release),
      .ch_rd_valid_o      (ch_rd_valid),
      .ch_rd_bank_o       (ch_rd_bank),
      .ch_rd_bin_o        (ch_rd_bin),
      .ch_rd_data_i       (ch_rd_data),
      .pilot_valid_o      (pilot_valid),
      .pilot_o            (pilot),
      .pilot_desc_valid_o (pilot_desc_valid),
      .pilot_desc_o       (pilot_desc),
      .corr_valid_i       (corr_valid),
      .corr_i             (corr),
      .cut_valid_i        (cut_valid),
      .cut_i              (cut),
      .cut_ignored_o      (cut_ignored),
      .credit_o           (credit),
      .credit_replay_o    (credit_replay),
      .rec_valid_o        (rec_valid),
      .rec_ready_i        (rec_ready),
      .rec_o              (rec),
      .burst_done_o       (burst_done),
      .burst_done_id_o    (burst_done_id),
      .burst_done_replay_o(burst_done_replay),
      .burst_done_slot_o  (burst_done_slot),
      .burst_done_snr_o   (burst_done_snr)
  );

  // Pilot tracking
  hm_track #(
      .Build(Build)
  ) u_track (
      .clk_i             (clk),
      .rst_ni            (rst_core_n),
      .cfg_slots_i       (cfg_slots),
      .pilot_valid_i     (pilot_valid),
      .pilot_i           (pilot),
      .pilot_desc_valid_i(pilot_desc_valid),
      .pilot_desc_i      (pilot_desc),
      .corr_valid_o      (corr_valid),
      .corr_o            (corr),
      .upd_valid_o       (upd_valid),
      .upd_o             (upd),
      .shift_valid_o     (window_shift_valid),
      .shift_o           (window_shift)
  );

  // Soft demapping and output stream
  hm_demap #(
      .Build(Build)
  ) u_demap (
      .clk_i      (clk),
      .rst_ni     (rst_core_n),
      .rec_valid_i(rec_valid),
      .rec_ready_o(rec_ready),
      .rec_i      (rec),
      .m_tvalid_o (demap_tvalid),
      .m_tready_i (m_llr_tready),
      .m_tdata_o  (m_llr_tdata),
      .m_tuser_o  (m_llr_tuser),
      .m_tlast_o  (m_llr_tlast)
  );

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_core_n || $time == 0;

  // Waived because disable iff samples the reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Ring and replay beats never meet
  a_beats_apart :
  assert property (@(posedge clk) disable iff (checks_off) !(ring_beat_valid && replay_beat_valid));
  a_descs_apart :
  assert property (@(posedge clk) disable iff (checks_off) !(ring_desc_valid && replay_desc_valid));

  // A request goes to exactly one source
  a_req_routed :
  assert property (@(posedge clk) disable iff (checks_off)
      req_valid && req_ready |-> (req.replay ? replay_req_ready : ring_req_ready));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
