// Frame scheduler test harness

module tb_hm_fft_sched
  import hm_pkg::*;
#(
    parameter bit Small = 1'b0
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  hm_cfg_slots_t                                            cfg_slots_i,
    input  logic                                                     burst_valid_i,
    input  hm_burst_t                                                burst_i,
    input  logic                                                     cut_valid_i,
    input  hm_cut_t                                                  cut_i,
    input  logic             [  HmTimeWidth-1:0]                     now_time_i,
    input  logic             [HmMaxAntennas-1:0]                     ant_dropped_i,
    input  logic                                                     credit_i,
    input  logic                                                     credit_replay_i,
    input  logic                                                     shift_valid_i,
    input  hm_window_shift_t                                         shift_i,
    input  logic             [              1:0]                     chest_bank_valid_i,
    input  logic             [              1:0]                     chest_bank_ready_i,
    input  logic             [              1:0][HmBurstIdWidth-1:0] chest_bank_burst_i,
    input  logic             [              1:0]                     chest_bank_replay_i,
    input  logic                                                     chest_bank_free_i,
    input  logic                                                     replay_offer_valid_i,
    input  hm_frame_req_t                                            replay_offer_i,
    input  logic                                                     frame_done_i,
    input  logic                                                     ces1_done_i,
    input  logic                                                     rot_valid_i,
    input  logic                                                     rot_last_i,
    input  logic                                                     desc_valid_i,
    input  hm_desc_t                                                 desc_i,
    output logic                                                     req_valid_o,
    input  logic                                                     req_ready_i,
    output hm_frame_req_t                                            req_o
);

  localparam hm_build_t Build = Small ? HmBuildSmall : HmBuildLarge;

  hm_fft_sched #(
      .Build(Build)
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
      .frame_done_i        (frame_done_i),
      .frame_drop_i        (1'b0),
      .frame_cancel_i      (1'b0),
      .ces1_done_i         (ces1_done_i),
      .rot_valid_i         (rot_valid_i),
      .rot_last_i          (rot_last_i),
      .desc_valid_i        (desc_valid_i),
      .desc_i              (desc_i),
      .req_valid_o         (req_valid_o),
      .req_ready_i         (req_ready_i),
      .req_o               (req_o)
  );

endmodule
