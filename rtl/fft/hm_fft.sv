// FFT unit

module hm_fft
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildDefault,
    parameter type burst_t = hm_burst_t,
    parameter type cut_t = hm_cut_t,
    parameter type req_t = hm_frame_req_t,
    parameter type rot_t = hm_rot_beat_t,
    parameter type desc_t = hm_desc_t,
    parameter type bin_t = hm_bin_t,
    parameter type shift_t = hm_window_shift_t,
    parameter int unsigned NumBanks = 2
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  hm_cfg_slots_t                                         cfg_slots_i,
    input  logic                                                  burst_valid_i,
    input  burst_t                                                burst_i,
    input  logic                                                  cut_valid_i,
    input  cut_t                                                  cut_i,
    input  logic          [  HmTimeWidth-1:0]                     now_time_i,
    input  logic          [HmMaxAntennas-1:0]                     ant_dropped_i,
    input  logic          [HmMaxAntennas-1:0]                     drop_i,
    input  logic          [HmMaxAntennas-1:0][   HmTimeWidth-1:0] drop_time_i,
    input  logic          [HmMaxAntennas-1:0]                     drop_whole_i,
    input  logic                                                  credit_i,
    input  logic                                                  credit_replay_i,
    input  logic                                                  shift_valid_i,
    input  shift_t                                                shift_i,
    input  logic          [     NumBanks-1:0]                     chest_bank_valid_i,
    input  logic          [     NumBanks-1:0]                     chest_bank_ready_i,
    input  logic          [     NumBanks-1:0][HmBurstIdWidth-1:0] chest_bank_burst_i,
    input  logic          [     NumBanks-1:0]                     chest_bank_replay_i,
    input  logic                                                  chest_bank_free_i,
    input  logic                                                  replay_offer_valid_i,
    input  req_t                                                  replay_offer_i,
    output logic                                                  req_valid_o,
    input  logic                                                  req_ready_i,
    output req_t                                                  req_o,
    input  logic                                                  rot_valid_i,
    input  rot_t                                                  rot_i,
    input  logic                                                  desc_valid_i,
    input  desc_t                                                 desc_i,
    output logic                                                  bin_valid_o,
    output bin_t                                                  bin_o,
    output logic                                                  desc_valid_o,
    output desc_t                                                 desc_o,
    output logic                                                  final_valid_o,
    output desc_t                                                 final_o,
    output logic                                                  idle_o
);

  logic frame_done;
  logic frame_drop;
  logic frame_cancel;
  logic start;
  desc_t start_desc;
  logic cancel;
  logic ces1_done;
  logic push;
  logic [HmMaxAntennas-1:0] use_set;

  // Note every CES1 frame that leaves for hm_chest
  assign ces1_done = desc_valid_o && desc_o.kind == HmFrameCes1;

  hm_fft_sched #(
      .Build   (Build),
      .burst_t (burst_t),
      .cut_t   (cut_t),
      .req_t   (req_t),
      .desc_t  (desc_t),
      .shift_t (shift_t),
      .NumBanks(NumBanks)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_slots_i         (cfg_slots_i),
      .burst_valid_i       (burst_valid_i),
      .burst_i             (burst_i),
      .cut_valid_i         (cut_valid_i),
      .cut_i               (cut_i),
      .now_time_i          (now_time_i),
      .ant_dropped_i       (ant_dropped_i),
      .credit_i            (credit_i),
      .credit_replay_i     (credit_replay_i),
      .shift_valid_i       (shift_valid_i),
      .shift_i             (shift_i),
      .chest_bank_valid_i  (chest_bank_valid_i),
      .chest_bank_ready_i  (chest_bank_ready_i),
      .chest_bank_burst_i  (chest_bank_burst_i),
      .chest_bank_replay_i (chest_bank_replay_i),
      .chest_bank_free_i   (chest_bank_free_i),
      .replay_offer_valid_i(replay_offer_valid_i),
      .replay_offer_i      (replay_offer_i),
      .frame_done_i        (frame_done),
      .frame_drop_i        (frame_drop),
      .frame_cancel_i      (frame_cancel),
      .ces1_done_i         (ces1_done),
      .rot_valid_i         (rot_valid_i),
      .rot_last_i          (rot_i.last),
      .desc_valid_i        (desc_valid_i),
      .desc_i              (desc_i),
      .req_valid_o         (req_valid_o),
      .req_ready_i         (req_ready_i),
      .req_o               (req_o)
  );

  hm_fft_drops #(
      .Build  (Build),
      .burst_t(burst_t),
      .cut_t  (cut_t),
      .req_t  (req_t),
      .desc_t (desc_t)
  ) u_drops (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_slots_i  (cfg_slots_i),
      .burst_valid_i(burst_valid_i),
      .burst_i      (burst_i),
      .cut_valid_i  (cut_valid_i),
      .cut_i        (cut_i),
      .req_valid_i  (req_valid_o),
      .req_i        (req_o),
      .drop_i       (drop_i),
      .drop_time_i  (drop_time_i),
      .drop_whole_i (drop_whole_i),
      .desc_valid_i (desc_valid_i),
      .desc_i       (desc_i),
      .push_i       (push),
      .use_o        (use_set)
  );

  hm_fft_cancel #(
      .burst_t(burst_t),
      .cut_t  (cut_t),
      .desc_t (desc_t)
  ) u_cancel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid_i),
      .burst_i      (burst_i),
      .cut_valid_i  (cut_valid_i),
      .cut_i        (cut_i),
      .start_i      (start),
      .start_desc_i (start_desc),
      .cancel_o     (cancel)
  );

  hm_fft_core #(
      .Build (Build),
      .rot_t (rot_t),
      .desc_t(desc_t),
      .bin_t (bin_t)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_slots_i   (cfg_slots_i),
      .rot_valid_i   (rot_valid_i),
      .rot_i         (rot_i),
      .desc_valid_i  (desc_valid_i),
      .desc_i        (desc_i),
      .use_i         (use_set),
      .bin_valid_o   (bin_valid_o),
      .bin_o         (bin_o),
      .desc_valid_o  (desc_valid_o),
      .desc_o        (desc_o),
      .idle_o        (idle_o),
      .frame_done_o  (frame_done),
      .frame_drop_o  (frame_drop),
      .frame_cancel_o(frame_cancel),
      .start_o       (start),
      .start_desc_o  (start_desc),
      .cancel_i      (cancel),
      .push_o        (push),
      .final_valid_o (final_valid_o),
      .final_o       (final_o)
  );

endmodule
