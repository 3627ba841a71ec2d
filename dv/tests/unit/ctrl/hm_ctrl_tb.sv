// Control unit test harness

module hm_ctrl_tb
  import hm_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam hm_build_t Build = Small ? HmBuildSmall : HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       presetn,
    input  logic                                       psel,
    input  logic                                       penable,
    input  logic                                       pwrite,
    input  logic [               11:0]                 paddr,
    input  logic [               31:0]                 pwdata,
    input  logic [                3:0]                 pstrb,
    input  logic [                2:0]                 pprot,
    output logic [               31:0]                 prdata,
    output logic                                       pready,
    output logic                                       pslverr,
    output logic                                       irq,
    input  logic                                       sample_valid,
    input  logic                                       sample_last,
    input  logic [    HmTimeWidth-1:0]                 sample_time,
    input  logic                                       cand_valid,
    input  logic [    HmTimeWidth-1:0]                 cand_start,
    input  logic [  HmMetricWidth-1:0]                 cand_metric,
    input  logic                                       false_alarm,
    input  logic                                       armed,
    input  logic                                       acq_valid,
    input  logic                                       acq_locked,
    input  logic [    HmTimeWidth-1:0]                 acq_start,
    input  logic [  HmCoarseWidth-1:0]                 acq_coarse,
    input  logic [  HmMetricWidth-1:0]                 acq_metric,
    input  logic                                       fine_valid,
    input  logic                                       fine_in_range,
    input  logic [    HmFreqWidth-1:0]                 fine_freq,
    input  logic                                       burst_done,
    input  logic [ HmBurstIdWidth-1:0]                 done_id,
    input  logic [    HmSlotWidth-1:0]                 done_slot,
    input  logic [     HmSnrWidth-1:0]                 done_snr,
    input  logic                                       overflow,
    input  logic [ HmBurstIdWidth-1:0]                 overflow_id,
    input  logic [                1:0]                 overflow_kind,
    input  logic [  HmSymIdxWidth-1:0]                 overflow_symbol,
    input  logic [    NumAntennas-1:0]                 ant_dropped,
    input  logic [    NumAntennas-1:0]                 ant_late,
    output logic [    NumAntennas-1:0]                 frame_drop,
    input  logic                                       frame_req_valid,
    input  logic                                       frame_req_ready,
    input  logic                                       frame_req_replay,
    input  logic [ HmBurstIdWidth-1:0]                 frame_req_id,
    input  logic [                1:0]                 frame_req_kind,
    input  logic [      HmCpWidth-1:0]                 frame_req_prefix,
    input  logic [    NumAntennas-1:0]                 ant_stalled,
    input  logic [    NumAntennas-1:0]                 clip_event,
    input  logic [ 16*NumAntennas-1:0]                 ant_power,
    input  logic                                       replay_pending,
    input  logic [               14:0]                 store_free,
    input  logic                                       replay_abort_valid,
    input  logic [ HmBurstIdWidth-1:0]                 replay_abort_burst,
    input  logic [    HmSlotWidth-1:0]                 replay_abort_slot,
    input  logic [  HmSymIdxWidth-1:0]                 replay_abort_last,
    input  logic                                       replay_abort_none,
    input  logic [HmSymCountWidth-1:0]                 replay_abort_dropped,
    input  logic                                       rotation_fail_valid,
    input  logic [ HmBurstIdWidth-1:0]                 rotation_fail_burst,
    input  logic                                       chest_error,
    output logic                                       burst_valid,
    output logic [ HmBurstIdWidth-1:0]                 burst_id,
    output logic [    HmSlotWidth-1:0]                 burst_slot,
    output logic [    HmTimeWidth-1:0]                 burst_start,
    output logic [    HmFreqWidth-1:0]                 burst_freq,
    output logic                                       burst_emit,
    output logic                                       burst_fallback,
    output logic [HmSymCountWidth-1:0]                 burst_symbols,
    output logic                                       cut_valid,
    output logic [ HmBurstIdWidth-1:0]                 cut_id,
    output logic [  HmSymIdxWidth-1:0]                 cut_last_valid,
    output logic                                       cut_none_valid,
    output logic                                       cut_replay,
    output logic [    HmSlotWidth-1:0]                 cut_slot,
    input  logic                                       cut_ignored,
    output logic                                       burst_active,
    output logic [    HmSlotWidth-1:0]                 active_slot,
    output logic                                       det_restart,
    output logic [     HmNumSlots-1:0][HmTagWidth-1:0] slot_tag,
    output logic                                       agc_enable,
    output logic [               15:0]                 agc_target,
    output logic [                3:0]                 agc_step,
    output logic [               15:0]                 stall_timeout,
    output logic [                7:0]                 clip_limit,
    output logic [               15:0]                 acq_lock_threshold,
    output logic [               23:0]                 replay_timeout
);

  hm_sample_t sample;
  hm_candidate_t cand;
  hm_acq_result_t acq;
  hm_fine_t fine;
  hm_desc_t overflow_desc;
  hm_burst_t burst;
  hm_cut_t cut;
  hm_cfg_slots_t cfg_slots;
  hm_frame_req_t frame_req;

  // Fill the stream structs from the flat test ports
  always_comb begin
    sample = '0;
    sample.time_index = sample_time;
    sample.vector_last = sample_last;
    cand = '0;
    cand.coarse_start = cand_start;
    cand.peak_metric = cand_metric;
    acq = '0;
    acq.locked = acq_locked;
    acq.start = acq_start;
    acq.coarse_offset = acq_coarse;
    acq.peak_metric = acq_metric;
    fine = '0;
    fine.in_range = fine_in_range;
    fine.freq = fine_freq;
    overflow_desc = '0;
    overflow_desc.burst_id = overflow_id;
    overflow_desc.kind = hm_frame_kind_e'(overflow_kind);
    overflow_desc.symbol = overflow_symbol;
    frame_req = '0;
    frame_req.replay = frame_req_replay;
    frame_req.desc.replay = frame_req_replay;
    frame_req.desc.burst_id = frame_req_id;
    frame_req.desc.kind = hm_frame_kind_e'(frame_req_kind);
    frame_req.prefix_skipped = frame_req_prefix;
  end

  hm_ctrl #(
      .Build(Build)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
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
      .sample_valid_i        (sample_valid),
      .sample_i              (sample),
      .cand_valid_i          (cand_valid),
      .cand_i                (cand),
      .false_alarm_i         (false_alarm),
      .armed_i               (armed),
      .acq_valid_i           (acq_valid),
      .acq_i                 (acq),
      .fine_valid_i          (fine_valid),
      .fine_i                (fine),
      .burst_valid_o         (burst_valid),
      .burst_o               (burst),
      .cut_valid_o           (cut_valid),
      .cut_o                 (cut),
      .cut_slot_o            (cut_slot),
      .cut_ignored_i         (cut_ignored),
      .burst_active_o        (burst_active),
      .burst_start_o         (),
      .burst_done_i          (burst_done),
      .done_burst_id_i       (done_id),
      .done_slot_i           (done_slot),
      .done_snr_i            (done_snr),
      .overflow_i            (overflow),
      .overflow_desc_i       (overflow_desc),
      .ant_dropped_i         (ant_dropped),
      .ant_late_i            (ant_late),
      .frame_drop_o          (frame_drop),
      .frame_req_valid_i     (frame_req_valid),
      .frame_req_ready_i     (frame_req_ready),
      .frame_req_i           (frame_req),
      .ant_stalled_i         (ant_stalled),
      .clip_event_i          (clip_event),
      .ant_power_i           (ant_power),
      .replay_pending_i      (replay_pending),
      .store_free_i          (store_free),
      .replay_abort_valid_i  (replay_abort_valid),
      .replay_abort_burst_i  (replay_abort_burst),
      .replay_abort_slot_i   (replay_abort_slot),
      .replay_abort_last_i   (replay_abort_last),
      .replay_abort_none_i   (replay_abort_none),
      .replay_abort_dropped_i(replay_abort_dropped),
      .rotation_fail_valid_i (rotation_fail_valid),
      .rotation_fail_burst_i (rotation_fail_burst),
      .chest_error_i         (chest_error)
  );

  // Flatten the outputs for the test
  assign burst_id = burst.burst_id;
  assign burst_slot = burst.slot;
  assign burst_start = burst.start;
  assign burst_freq = burst.freq;
  assign burst_emit = burst.emit;
  assign burst_fallback = burst.fallback;
  assign burst_symbols = cfg_slots[burst.slot].num_symbols;
  assign cut_id = cut.burst_id;
  assign cut_last_valid = cut.last_valid;
  assign cut_none_valid = cut.none_valid;
  assign cut_replay = cut.replay;

  always_comb begin
    for (int s = 0; s < HmNumSlots; s++) begin
      slot_tag[s] = cfg_slots[s].tag;
    end
  end

endmodule
