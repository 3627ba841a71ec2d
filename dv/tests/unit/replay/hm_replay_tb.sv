// Replay store testbench top

module hm_replay_tb
  import hm_pkg::*;
#(
    parameter  bit        Small = 1'b0,
    localparam hm_build_t Build = Small ? HmBuildSmall : HmBuildLarge
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  hm_cfg_slots_t                               cfg_slots_i,
    input  logic             [HmReplayTimeoutWidth-1:0] replay_timeout_i,
    input  logic                                        burst_valid_i,
    input  hm_burst_t                                   burst_i,
    input  logic                                        cut_valid_i,
    input  hm_cut_t                                     cut_i,
    input  logic                                        live_beat_valid_i,
    input  hm_frame_beat_t                              live_beat_i,
    input  logic                                        live_desc_valid_i,
    input  hm_desc_t                                    live_desc_i,
    input  logic                                        final_valid_i,
    input  hm_desc_t                                    final_i,
    output logic             [   HmReplayFreeWidth-1:0] store_free_o,
    output logic                                        replay_pending_o,
    output logic                                        offer_valid_o,
    output hm_frame_req_t                               offer_o,
    input  logic                                        req_valid_i,
    output logic                                        req_ready_o,
    input  hm_frame_req_t                               req_i,
    output logic                                        beat_valid_o,
    output hm_frame_beat_t                              beat_o,
    output logic                                        desc_valid_o,
    output hm_desc_t                                    desc_o,
    output logic                                        abort_valid_o,
    output hm_replay_abort_t                            abort_o
);

  hm_replay #(
      .Build(Build)
  ) u_replay (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_slots_i      (cfg_slots_i),
      .replay_timeout_i (replay_timeout_i),
      .burst_valid_i    (burst_valid_i),
      .burst_i          (burst_i),
      .cut_valid_i      (cut_valid_i),
      .cut_i            (cut_i),
      .live_beat_valid_i(live_beat_valid_i),
      .live_beat_i      (live_beat_i),
      .live_desc_valid_i(live_desc_valid_i),
      .live_desc_i      (live_desc_i),
      .final_valid_i    (final_valid_i),
      .final_i          (final_i),
      .store_free_o     (store_free_o),
      .replay_pending_o (replay_pending_o),
      .offer_valid_o    (offer_valid_o),
      .offer_o          (offer_o),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .beat_valid_o     (beat_valid_o),
      .beat_o           (beat_o),
      .desc_valid_o     (desc_valid_o),
      .desc_o           (desc_o),
      .abort_valid_o    (abort_valid_o),
      .abort_o          (abort_o)
  );

endmodule
