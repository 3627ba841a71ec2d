// Drop-set bench with flat request and burst ports
module hm_ctrl_drops_tb_wrap
  import hm_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  hm_cfg_slots_t                      cfg_slots_i,
    input  logic                               burst_active_i,
    input  logic          [ HmMaxAntennas-1:0] ant_dropped_i,
    input  logic          [ HmMaxAntennas-1:0] ant_late_i,
    input  logic                               take_i,
    input  logic                               release_i,
    input  logic                               burst_valid_i,
    input  logic          [HmBurstIdWidth-1:0] burst_id_i,
    input  logic          [   HmSlotWidth-1:0] burst_slot_i,
    input  logic                               cut_valid_i,
    input  logic          [HmBurstIdWidth-1:0] cut_burst_id_i,
    input  logic          [ HmSymIdxWidth-1:0] cut_last_valid_i,
    input  logic                               cut_none_valid_i,
    input  logic                               req_valid_i,
    input  logic                               req_ready_i,
    input  logic          [HmBurstIdWidth-1:0] req_burst_id_i,
    input  logic                               burst_done_i,
    input  logic          [HmBurstIdWidth-1:0] done_burst_id_i,
    output logic                               burst_start_o,
    output logic          [ HmMaxAntennas-1:0] frame_drop_o,
    output logic          [ HmMaxAntennas-1:0] stream_drop_o
);
  hm_burst_t burst;
  hm_frame_req_t req;
  hm_cut_t cut;

  always_comb begin
    burst = '0;
    burst.burst_id = burst_id_i;
    burst.slot = burst_slot_i;
    req = '0;
    req.desc.burst_id = req_burst_id_i;
    cut = '0;
    cut.burst_id = cut_burst_id_i;
    cut.last_valid = cut_last_valid_i;
    cut.none_valid = cut_none_valid_i;
  end

  hm_ctrl_drops u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_slots_i    (cfg_slots_i),
      .burst_active_i (burst_active_i),
      .ant_dropped_i  (ant_dropped_i),
      .ant_late_i     (ant_late_i),
      .take_i         (take_i),
      .release_i      (release_i),
      .burst_valid_i  (burst_valid_i),
      .burst_i        (burst),
      .cut_valid_i    (cut_valid_i),
      .cut_i          (cut),
      .req_valid_i    (req_valid_i),
      .req_ready_i    (req_ready_i),
      .req_i          (req),
      .burst_done_i   (burst_done_i),
      .done_burst_id_i(done_burst_id_i),
      .burst_start_o  (burst_start_o),
      .frame_drop_o   (frame_drop_o),
      .stream_drop_o  (stream_drop_o)
  );
endmodule
