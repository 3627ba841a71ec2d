// Channel estimator bench top

module hm_chest_tb_wrap
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    parameter  bit          SmallBuild  = 1'b0,
    localparam hm_build_t   Build       = SmallBuild ? HmBuildSmall : HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  hm_cfg_slots_t                                                         cfg_slots_i,
    input  logic                                                                  bin_valid_i,
    input  hm_bin_t                                                               bin_i,
    input  logic                                                                  desc_valid_i,
    input  hm_desc_t                                                              desc_i,
    input  logic                                                                  cut_valid_i,
    input  hm_cut_t                                                               cut_i,
    input  logic          [            1:0]                                       bank_release_i,
    output logic                                                                  bank_free_o,
    output logic          [            1:0]                                       bank_valid_o,
    output logic          [            1:0]                                       bank_ready_o,
    output logic          [            1:0][HmBurstIdWidth-1:0]                   bank_burst_o,
    output logic          [            1:0]                                       bank_replay_o,
    output logic          [            1:0][   NumAntennas-1:0][  HmExpWidth-1:0] bank_exp_o,
    output logic          [            1:0][   NumAntennas-1:0][HmNoiseWidth-1:0] noise_var_o,
    input  logic                                                                  ch_rd_valid_i,
    input  logic                                                                  ch_rd_bank_i,
    input  logic          [ HmBinWidth-1:0]                                       ch_rd_bin_i,
    output hm_chan_t      [NumAntennas-1:0]                                       ch_rd_data_o,
    output logic                                                                  check_fail_o,
    output logic          [HmBurstIdWidth-1:0]                                    check_burst_o,
    output logic                                                                  error_o
);

  hm_chest #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_slots_i   (cfg_slots_i),
      .bin_valid_i   (bin_valid_i),
      .bin_i         (bin_i),
      .desc_valid_i  (desc_valid_i),
      .desc_i        (desc_i),
      .cut_valid_i   (cut_valid_i),
      .cut_i         (cut_i),
      .bank_release_i(bank_release_i),
      .bank_free_o   (bank_free_o),
      .bank_valid_o  (bank_valid_o),
      .bank_ready_o  (bank_ready_o),
      .bank_burst_o  (bank_burst_o),
      .bank_replay_o (bank_replay_o),
      .bank_exp_o    (bank_exp_o),
      .noise_var_o   (noise_var_o),
      .ch_rd_valid_i (ch_rd_valid_i),
      .ch_rd_bank_i  (ch_rd_bank_i),
      .ch_rd_bin_i   (ch_rd_bin_i),
      .ch_rd_data_o  (ch_rd_data_o),
      .check_fail_o  (check_fail_o),
      .check_burst_o (check_burst_o),
      .error_o       (error_o)
  );

endmodule
