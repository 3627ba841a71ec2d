// Acquisition and fine estimate testbench top

module hm_acq_tb
  import hm_pkg::*;
#(
    parameter  bit          Small       = 1'b0,
    localparam hm_build_t   Build       = Small ? HmBuildSmall : HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  hm_cfg_slots_t                         cfg_slots_i,
    input  logic           [     HmSlotWidth-1:0] acq_slot_i,
    input  logic           [HmThresholdWidth-1:0] acq_lock_threshold_i,
    input  logic                                  sample_valid_i,
    input  hm_sample_t                            sample_i,
    input  logic                                  cand_valid_i,
    input  hm_candidate_t                         cand_i,
    output logic                                  acq_valid_o,
    output hm_acq_result_t                        acq_o,
    output logic                                  acq_busy_o,
    output logic           [     NumAntennas-1:0] pair_valid_o,
    output hm_pair_t       [     NumAntennas-1:0] pair_o,
    output logic                                  fine_abort_o,
    input  logic                                  req_valid_i,
    output logic                                  req_ready_o,
    input  hm_frame_req_t                         req_i,
    input  logic                                  cut_valid_i,
    input  hm_cut_t                               cut_i,
    output logic                                  beat_valid_o,
    output hm_frame_beat_t                        beat_o,
    output logic                                  desc_valid_o,
    output hm_desc_t                              desc_o,
    output logic                                  overflow_o,
    output hm_desc_t                              overflow_desc_o,
    output logic           [     HmTimeWidth-1:0] now_time_o,
    output logic                                  now_valid_o,
    output logic                                  fine_valid_o,
    output hm_fine_t                              fine_o
);

  hm_acq #(
      .Build(Build)
  ) u_acq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_slots_i         (cfg_slots_i),
      .acq_slot_i          (acq_slot_i),
      .acq_lock_threshold_i(acq_lock_threshold_i),
      .sample_valid_i      (sample_valid_i),
      .sample_i            (sample_i),
      .cand_valid_i        (cand_valid_i),
      .cand_i              (cand_i),
      .acq_valid_o         (acq_valid_o),
      .acq_o               (acq_o),
      .acq_busy_o          (acq_busy_o),
      .pair_valid_o        (pair_valid_o),
      .pair_o              (pair_o),
      .fine_abort_o        (fine_abort_o),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (req_i),
      .cut_valid_i         (cut_valid_i),
      .cut_i               (cut_i),
      .beat_valid_o        (beat_valid_o),
      .beat_o              (beat_o),
      .desc_valid_o        (desc_valid_o),
      .desc_o              (desc_o),
      .overflow_o          (overflow_o),
      .overflow_desc_o     (overflow_desc_o),
      .now_time_o          (now_time_o),
      .now_valid_o         (now_valid_o)
  );

  hm_fine #(
      .Build(Build)
  ) u_fine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_slots_i (cfg_slots_i),
      .fine_slot_i (acq_slot_i),
      .acq_valid_i (acq_valid_o),
      .acq_i       (acq_o),
      .pair_valid_i(pair_valid_o),
      .pair_i      (pair_o),
      .abort_i     (fine_abort_o),
      .fine_valid_o(fine_valid_o),
      .fine_o      (fine_o)
  );

endmodule
