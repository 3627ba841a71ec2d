// FFT unit test harness

module tb_hm_fft
  import hm_pkg::*;
#(
    parameter bit Small = 1'b0
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     link_done_i,
    // Configuration slots
    input  logic [              HmNumSlots-1:0][ HmFftLog2Width-1:0] slot_log2_i,
    input  logic [              HmNumSlots-1:0][      HmCpWidth-1:0] slot_cp_i,
    input  logic [              HmNumSlots-1:0][  HmPeriodWidth-1:0] slot_period_i,
    input  logic [              HmNumSlots-1:0][  HmMaxAntennas-1:0] slot_mask_i,
    input  logic [              HmNumSlots-1:0][HmSymCountWidth-1:0] slot_symbols_i,
    // Bursts and cuts
    input  logic                                                     burst_valid_i,
    input  logic [          HmBurstIdWidth-1:0]                      burst_id_i,
    input  logic [             HmSlotWidth-1:0]                      burst_slot_i,
    input  logic [             HmTimeWidth-1:0]                      burst_start_i,
    input  logic [             HmFreqWidth-1:0]                      burst_freq_i,
    input  logic                                                     burst_emit_i,
    input  logic                                                     burst_fallback_i,
    input  logic                                                     cut_valid_i,
    input  logic                                                     cut_replay_i,
    input  logic [          HmBurstIdWidth-1:0]                      cut_burst_i,
    input  logic [           HmSymIdxWidth-1:0]                      cut_last_i,
    input  logic                                                     cut_none_i,
    input  logic [             HmTimeWidth-1:0]                      now_time_i,
    input  logic [           HmMaxAntennas-1:0]                      ant_dropped_i,
    input  logic                                                     credit_i,
    input  logic [                         1:0]                      chest_valid_i,
    input  logic [                         1:0]                      chest_ready_i,
    input  logic [                         1:0][ HmBurstIdWidth-1:0] chest_burst_i,
    // Requests
    output logic                                                     req_valid_o,
    input  logic                                                     req_ready_i,
    output logic [             HmTimeWidth-1:0]                      req_first_o,
    output logic [               HmCpWidth-1:0]                      req_skip_o,
    output logic [          HmFftLog2Width-1:0]                      req_log2_o,
    output logic [           HmMaxAntennas-1:0]                      req_mask_o,
    output logic [          HmBurstIdWidth-1:0]                      req_burst_o,
    output logic [             HmSlotWidth-1:0]                      req_slot_o,
    output logic [                         1:0]                      req_kind_o,
    output logic [           HmSymIdxWidth-1:0]                      req_symbol_o,
    output logic                                                     req_last_symbol_o,
    output logic                                                     req_emit_o,
    output logic                                                     req_fallback_o,
    output logic [           HmMaxAntennas-1:0]                      req_ant_frame_o,
    output logic [           HmMaxAntennas-1:0]                      req_ant_use_o,
    output logic [             HmTimeWidth-1:0]                      req_first_time_o,
    output logic [             HmFreqWidth-1:0]                      req_freq_o,
    // Derotated beats
    input  logic                                                     rot_valid_i,
    input  logic                                                     rot_first_i,
    input  logic                                                     rot_last_i,
    input  logic [           HmAntIdxWidth-1:0]                      rot_antenna_i,
    input  logic [              HmRotWidth-1:0]                      rot_re_i,
    input  logic [              HmRotWidth-1:0]                      rot_im_i,
    input  logic                                                     desc_valid_i,
    input  logic [             HmSlotWidth-1:0]                      desc_slot_i,
    input  logic [           HmMaxAntennas-1:0]                      desc_ant_frame_i,
    input  logic [           HmMaxAntennas-1:0]                      desc_ant_use_i,
    input  logic [          HmBurstIdWidth-1:0]                      desc_burst_i,
    input  logic [           HmSymIdxWidth-1:0]                      desc_symbol_i,
    input  logic [                         1:0]                      desc_kind_i,
    input  logic [             HmTimeWidth-1:0]                      desc_first_time_i,
    input  logic                                                     desc_replay_i,
    // Drops of hm_ingress
    input  logic [           HmMaxAntennas-1:0]                      drop_i,
    input  logic [           HmMaxAntennas-1:0][    HmTimeWidth-1:0] drop_time_i,
    input  logic [           HmMaxAntennas-1:0]                      drop_whole_i,
    // Bins
    output logic                                                     bin_valid_o,
    output logic                                                     bin_first_o,
    output logic                                                     bin_last_o,
    output logic [              HmBinWidth-1:0]                      bin_index_o,
    output logic [           HmAntIdxWidth-1:0]                      bin_antenna_o,
    output logic [          HmBinDataWidth-1:0]                      bin_re_o,
    output logic [          HmBinDataWidth-1:0]                      bin_im_o,
    output logic                                                     out_desc_valid_o,
    output logic [HmMaxAntennas*HmExpWidth-1:0]                      out_exponent_o,
    output logic [          HmBurstIdWidth-1:0]                      out_burst_o,
    output logic [           HmSymIdxWidth-1:0]                      out_symbol_o,
    output logic [                         1:0]                      out_kind_o,
    output logic [           HmMaxAntennas-1:0]                      out_ant_use_o,
    output logic                                                     final_valid_o,
    output logic [          HmBurstIdWidth-1:0]                      final_burst_o,
    output logic [           HmMaxAntennas-1:0]                      final_ant_use_o,
    output logic                                                     idle_o
);

  localparam hm_build_t Build = Small ? HmBuildSmall : HmBuildLarge;

  hm_cfg_slots_t cfg_slots;
  hm_burst_t burst;
  hm_cut_t cut;
  hm_frame_req_t req;
  hm_rot_beat_t rot;
  hm_desc_t desc_in;
  hm_desc_t desc_out;
  hm_bin_t bin;
  hm_desc_t desc_final;
  logic frame_done;
  logic frame_drop;
  logic frame_cancel;
  logic start;
  hm_desc_t start_desc;
  logic cancel;
  logic push;
  logic [HmMaxAntennas-1:0] use_set;

  // Pack the configuration
  always_comb begin
    cfg_slots = '0;
    for (int s = 0; s < HmNumSlots; s++) begin
      cfg_slots[s].fft_log2 = slot_log2_i[s];
      cfg_slots[s].cp_len = slot_cp_i[s];
      cfg_slots[s].sample_period = slot_period_i[s];
      cfg_slots[s].ant_mask = slot_mask_i[s];
      cfg_slots[s].num_symbols = slot_symbols_i[s];
    end
  end

  // Pack the inputs
  always_comb begin
    burst = '0;
    burst.burst_id = burst_id_i;
    burst.slot = burst_slot_i;
    burst.start = burst_start_i;
    burst.freq = burst_freq_i;
    burst.emit = burst_emit_i;
    burst.fallback = burst_fallback_i;
    cut = '0;
    cut.replay = cut_replay_i;
    cut.burst_id = cut_burst_i;
    cut.last_valid = cut_last_i;
    cut.none_valid = cut_none_i;
    rot = '0;
    rot.first = rot_first_i;
    rot.last = rot_last_i;
    rot.antenna = rot_antenna_i;
    rot.re = rot_re_i;
    rot.im = rot_im_i;
    desc_in = '0;
    desc_in.slot = desc_slot_i;
    desc_in.ant_frame = desc_ant_frame_i;
    desc_in.ant_use = desc_ant_use_i;
    desc_in.burst_id = desc_burst_i;
    desc_in.symbol = desc_symbol_i;
    desc_in.kind = hm_frame_kind_e'(desc_kind_i);
    desc_in.first_time = desc_first_time_i;
    desc_in.replay = desc_replay_i;
  end

  // The scheduler counts finished frames only when the test links it to
  // the transform, so that transform tests can drive frames of their own.
  hm_fft_sched #(
      .Build(Build)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_slots_i         (cfg_slots),
      .burst_valid_i       (burst_valid_i),
      .burst_i             (burst),
      .cut_valid_i         (cut_valid_i),
      .cut_i               (cut),
      .now_time_i          (now_time_i),
      .ant_dropped_i       (ant_dropped_i),
      .credit_i            (credit_i),
      .credit_replay_i     (1'b0),
      .shift_valid_i       (1'b0),
      .shift_i             ('0),
      .chest_bank_valid_i  (chest_valid_i),
      .chest_bank_ready_i  (chest_ready_i),
      .chest_bank_burst_i  (chest_burst_i),
      .chest_bank_replay_i ('0),
      .chest_bank_free_i   (1'b1),
      .replay_offer_valid_i(1'b0),
      .replay_offer_i      ('0),
      .frame_done_i        (frame_done && link_done_i),
      .frame_drop_i        (frame_drop && link_done_i),
      .frame_cancel_i      (frame_cancel && link_done_i),
      .ces1_done_i         (out_desc_valid_o && desc_out.kind == HmFrameCes1 && link_done_i),
      .rot_valid_i         (rot_valid_i),
      .rot_last_i          (rot_last_i),
      .desc_valid_i        (desc_valid_i),
      .desc_i              (desc_in),
      .req_valid_o         (req_valid_o),
      .req_ready_i         (req_ready_i),
      .req_o               (req)
  );

  hm_fft_drops #(
      .Build(Build)
  ) u_drops (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_slots_i  (cfg_slots),
      .burst_valid_i(burst_valid_i),
      .burst_i      (burst),
      .cut_valid_i  (cut_valid_i),
      .cut_i        (cut),
      .req_valid_i  (req_valid_o),
      .req_i        (req),
      .drop_i       (drop_i),
      .drop_time_i  (drop_time_i),
      .drop_whole_i (drop_whole_i),
      .desc_valid_i (desc_valid_i),
      .desc_i       (desc_in),
      .push_i       (push),
      .use_o        (use_set)
  );

  hm_fft_cancel u_cancel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid_i),
      .burst_i      (burst),
      .cut_valid_i  (cut_valid_i),
      .cut_i        (cut),
      .start_i      (start),
      .start_desc_i (start_desc),
      .cancel_o     (cancel)
  );

  hm_fft_core #(
      .Build(Build)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_slots_i   (cfg_slots),
      .rot_valid_i   (rot_valid_i),
      .rot_i         (rot),
      .desc_valid_i  (desc_valid_i),
      .desc_i        (desc_in),
      .use_i         (use_set),
      .bin_valid_o   (bin_valid_o),
      .bin_o         (bin),
      .desc_valid_o  (out_desc_valid_o),
      .desc_o        (desc_out),
      .idle_o        (idle_o),
      .frame_done_o  (frame_done),
      .frame_drop_o  (frame_drop),
      .frame_cancel_o(frame_cancel),
      .start_o       (start),
      .start_desc_o  (start_desc),
      .cancel_i      (cancel),
      .push_o        (push),
      .final_valid_o (final_valid_o),
      .final_o       (desc_final)
  );

  // Unpack the outputs
  assign req_first_o = req.first_sample;
  assign req_skip_o = req.prefix_skipped;
  assign req_log2_o = req.fft_log2;
  assign req_mask_o = req.ant_mask;
  assign req_burst_o = req.desc.burst_id;
  assign req_slot_o = req.desc.slot;
  assign req_kind_o = req.desc.kind;
  assign req_symbol_o = req.desc.symbol;
  assign req_last_symbol_o = req.desc.last_symbol;
  assign req_emit_o = req.desc.emit;
  assign req_fallback_o = req.desc.fallback;
  assign req_ant_frame_o = req.desc.ant_frame;
  assign req_ant_use_o = req.desc.ant_use;
  assign req_first_time_o = req.desc.first_time;
  assign req_freq_o = req.desc.freq;
  assign bin_first_o = bin.first;
  assign bin_last_o = bin.last;
  assign bin_index_o = bin.bin;
  assign bin_antenna_o = bin.antenna;
  assign bin_re_o = bin.re;
  assign bin_im_o = bin.im;
  assign out_exponent_o = desc_out.exponent;
  assign out_burst_o = desc_out.burst_id;
  assign out_symbol_o = desc_out.symbol;
  assign out_kind_o = desc_out.kind;
  assign out_ant_use_o = desc_out.ant_use;
  assign final_burst_o = desc_final.burst_id;
  assign final_ant_use_o = desc_final.ant_use;

endmodule
