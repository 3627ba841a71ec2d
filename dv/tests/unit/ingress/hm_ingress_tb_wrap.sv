// Ingress bench with one AXI4-Stream port per antenna
module hm_ingress_tb_wrap
  import hm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  hm_cfg_slots_t                   cfg_slots_i,
    input  logic          [HmSlotWidth-1:0] active_slot_i,
    input  logic          [           23:0] s0_axis_tdata,
    input  logic                            s0_axis_tvalid,
    output logic                            s0_axis_tready,
    input  logic          [           23:0] s1_axis_tdata,
    input  logic                            s1_axis_tvalid,
    output logic                            s1_axis_tready,
    input  logic          [           23:0] s2_axis_tdata,
    input  logic                            s2_axis_tvalid,
    output logic                            s2_axis_tready,
    input  logic          [           23:0] s3_axis_tdata,
    input  logic                            s3_axis_tvalid,
    output logic                            s3_axis_tready,
    input  logic                            burst_active_i,
    input  logic                            burst_start_i,
    input  logic          [           15:0] stall_timeout_i,
    input  logic          [           11:0] clip_limit_i,
    input  logic                            agc_enable_i,
    input  logic          [           15:0] agc_target_i,
    input  logic          [            3:0] agc_step_i,
    output logic                            smp_valid_o,
    output hm_sample_t                      smp_o,
    output logic          [ HmAgcWidth-1:0] agc_gain_o,
    output logic          [            3:0] ant_late_o,
    output logic          [            3:0] ant_stalled_o,
    output logic          [            3:0] ant_dropped_o,
    output logic          [           95:0] drop_time_o,
    output logic          [            3:0] drop_whole_o,
    output logic          [            3:0] clip_event_o,
    output logic          [           63:0] power_o
);
  logic [3:0][15:0] power;
  logic [3:0][HmTimeWidth-1:0] drop_time;

  hm_ingress u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_slots_i    (cfg_slots_i),
      .active_slot_i  (active_slot_i),
      .s_tvalid_i     ({s3_axis_tvalid, s2_axis_tvalid, s1_axis_tvalid, s0_axis_tvalid}),
      .s_tready_o     ({s3_axis_tready, s2_axis_tready, s1_axis_tready, s0_axis_tready}),
      .s_tdata_i      ({s3_axis_tdata, s2_axis_tdata, s1_axis_tdata, s0_axis_tdata}),
      .burst_active_i (burst_active_i),
      .burst_start_i  (burst_start_i),
      .stall_timeout_i(stall_timeout_i),
      .clip_limit_i   (clip_limit_i),
      .agc_enable_i   (agc_enable_i),
      .agc_target_i   (agc_target_i),
      .agc_step_i     (agc_step_i),
      .smp_valid_o    (smp_valid_o),
      .smp_o          (smp_o),
      .agc_gain_o     (agc_gain_o),
      .ant_late_o     (ant_late_o),
      .ant_stalled_o  (ant_stalled_o),
      .ant_dropped_o  (ant_dropped_o),
      .drop_time_o    (drop_time),
      .drop_whole_o   (drop_whole_o),
      .clip_event_o   (clip_event_o),
      .power_o        (power)
  );

  assign power_o = power;
  assign drop_time_o = drop_time;
endmodule
