// Equalizer

module hm_eq
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build    = HmBuildDefault,
    parameter  type         bin_t    = hm_bin_t,
    parameter  type         desc_t   = hm_desc_t,
    parameter  type         pilot_t  = hm_pilot_t,
    parameter  type         corr_t   = hm_track_corr_t,
    parameter  type         rec_t    = hm_eq_rec_t,
    parameter  type         cut_t    = hm_cut_t,
    localparam int unsigned NumAnt   = Build.num_antennas,
    localparam int unsigned NumBanks = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input hm_cfg_slots_t cfg_slots_i,
    input logic [HmSlotWidth-1:0] cut_slot_i,
    input logic bin_valid_i,
    input bin_t bin_i,
    input logic desc_valid_i,
    input desc_t desc_i,
    input logic [NumBanks-1:0] bank_valid_i,
    input logic [NumBanks-1:0] bank_ready_i,
    input logic [NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst_i,
    input logic [NumBanks-1:0] bank_replay_i,
    input logic [NumBanks-1:0][NumAnt-1:0][HmExpWidth-1:0] bank_exp_i,
    input logic [NumBanks-1:0][NumAnt-1:0][HmNoiseWidth-1:0] noise_var_i,
    output logic [NumBanks-1:0] bank_release_o,
    output logic ch_rd_valid_o,
    output logic ch_rd_bank_o,
    output logic [HmBinWidth-1:0] ch_rd_bin_o,
    input logic [NumAnt-1:0][2*HmChanWidth-1:0] ch_rd_data_i,
    output logic pilot_valid_o,
    output pilot_t pilot_o,
    output logic pilot_desc_valid_o,
    output desc_t pilot_desc_o,
    input logic corr_valid_i,
    input corr_t corr_i,
    input logic cut_valid_i,
    input cut_t cut_i,
    output logic cut_ignored_o,
    output logic credit_o,
    output logic credit_replay_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output rec_t rec_o,
    output logic burst_done_o,
    output logic [HmBurstIdWidth-1:0] burst_done_id_o,
    output logic burst_done_replay_o,
    output logic [HmSlotWidth-1:0] burst_done_slot_o,
    output logic [HmSnrWidth-1:0] burst_done_snr_o
);

  localparam int unsigned NumSlots = HmSymbolCredits + HmReplayCredits;
  localparam int unsigned SlotWidth = hm_clog2(NumSlots);
  localparam int unsigned NMaxLog2 = Build.fft_max_log2;
  localparam int unsigned RamDepth = NumSlots * (2 ** NMaxLog2);
  localparam int unsigned AddrWidth = hm_clog2(RamDepth);
  localparam int unsigned EntryWidth = 2 * HmEqWidth + HmReliabilityWidth;
  localparam int unsigned MantWidth = 17;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned ZShiftWidth = 8;
  localparam int unsigned KWidth = HmBinWidth + 1;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [HmBinWidth-1:0] bin;
    logic frame_last;
  } comb_user_t;

  // Weights
  logic [NumBanks-1:0][NumAnt-1:0][MantWidth-1:0] weight_mant;
  logic [NumBanks-1:0][NumAnt-1:0][ShiftWidth-1:0] weight_shift;
  logic [NumBanks-1:0] weight_ready;

  // Intake to combiner
  logic [HmBurstIdWidth-1:0] query_burst;
  logic query_hit;
  logic query_none;
  logic [HmSymIdxWidth-1:0] query_last;
  logic frame_valid;
  desc_t frame_desc;
  logic frame_no_bank;
  logic [SlotWidth-1:0] alloc_slot;
  logic alloc_discard;
  logic ces_credit;
  logic ces_credit_replay;
  logic comb_valid;
  logic comb_bin_start;
  logic comb_bin_end;
  logic comb_use;
  comb_user_t comb_user;
  logic signed [HmBinDataWidth-1:0] y_re;
  logic signed [HmBinDataWidth-1:0] y_im;
  logic signed [HmChanWidth-1:0] h_re;
  logic signed [HmChanWidth-1:0] h_im;
  logic [MantWidth-1:0] beat_mant;
  logic signed [ZShiftWidth-1:0] shift_z;
  logic [ShiftWidth-1:0] shift_d;

  // Combined bins
  logic x_valid;
  comb_user_t x_user;
  logic signed [HmEqWidth-1:0] x_re;
  logic signed [HmEqWidth-1:0] x_im;
  logic [HmReliabilityWidth-1:0] reliability;
  logic [NumSlots-1:0] write_ok;
  logic [NumSlots-1:0] slot_discard;
  logic pilot_start;
  logic [SlotWidth-1:0] pilot_slot;
  logic alloc;

  // Readout
  logic tok_valid;
  logic tok_header;
  logic tok_data;
  logic tok_skip;
  logic tok_end;
  logic tok_abort;
  logic [SlotWidth-1:0] tok_slot;
  logic signed [KWidth-1:0] tok_k;
  logic signed [HmEqWidth-1:0] tok_cpe_re;
  logic signed [HmEqWidth-1:0] tok_cpe_im;
  logic signed [HmEqWidth-1:0] tok_slope;
  hm_rec_header_t tok_abort_hdr;
  logic tok_abort_replay;
  logic [HmSlotWidth-1:0] tok_abort_slot;
  logic [AddrWidth-1:0] tok_raddr;
  logic ram_ren;
  logic [AddrWidth-1:0] ram_raddr;
  logic [EntryWidth-1:0] ram_rdata;
  logic space;
  logic abort_busy;
  logic [SlotWidth-1:0] head_slot;
  hm_rec_header_t head_hdr;
  hm_mod_e head_mod;
  logic head_replay;
  logic [HmSlotWidth-1:0] head_cfg_slot;
  logic head_discard;
  logic release_slot;
  logic [SlotWidth-1:0] released_slot;

  // Cut table and issue
  logic cut_take;
  logic [SlotWidth-1:0] order_head;
  logic order_ready;
  logic [HmSlotWidth-1:0] order_cfg_slot;
  logic [SlotWidth-1:0] issue_slot;
  logic [HmSlotWidth-1:0] issue_cfg_slot;
  logic [HmBurstIdWidth-1:0] issue_burst;
  logic [HmSymIdxWidth-1:0] issue_symbol;
  logic issue_replay;
  logic start_slot;
  logic start_abort;
  logic issue_end;
  logic abort_found;
  logic [HmBurstIdWidth-1:0] abort_burst;
  logic [HmSymIdxWidth-1:0] abort_last;
  logic abort_none;
  logic abort_fallback;
  logic abort_replay;
  logic [HmSlotWidth-1:0] abort_cfg_slot;

  hm_eq_weights #(
      .Build(Build)
  ) u_weights (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bank_ready_i  (bank_ready_i),
      .noise_var_i   (noise_var_i),
      .weight_mant_o (weight_mant),
      .weight_shift_o(weight_shift),
      .weight_ready_o(weight_ready)
  );

  hm_eq_intake #(
      .Build (Build),
      .bin_t (bin_t),
      .desc_t(desc_t),
      .cut_t (cut_t)
  ) u_intake (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bin_valid_i        (bin_valid_i),
      .bin_i              (bin_i),
      .desc_valid_i       (desc_valid_i),
      .desc_i             (desc_i),
      .bank_valid_i       (bank_valid_i),
      .bank_burst_i       (bank_burst_i),
      .bank_replay_i      (bank_replay_i),
      .bank_exp_i         (bank_exp_i),
      .weight_mant_i      (weight_mant),
      .weight_shift_i     (weight_shift),
      .bank_release_o     (bank_release_o),
      .ch_rd_valid_o      (ch_rd_valid_o),
      .ch_rd_bank_o       (ch_rd_bank_o),
      .ch_rd_bin_o        (ch_rd_bin_o),
      .ch_rd_data_i       (ch_rd_data_i),
      .cut_valid_i        (cut_valid_i),
      .cut_i              (cut_i),
      .query_burst_o      (query_burst),
      .query_hit_i        (query_hit),
      .query_none_i       (query_none),
      .query_last_i       (query_last),
      .frame_valid_o      (frame_valid),
      .frame_desc_o       (frame_desc),
      .frame_no_bank_o    (frame_no_bank),
      .alloc_slot_i       (alloc_slot),
      .alloc_discard_i    (alloc_discard),
      .ces_credit_o       (ces_credit),
      .ces_credit_replay_o(ces_credit_replay),
      .comb_valid_o       (comb_valid),
      .comb_bin_start_o   (comb_bin_start),
      .comb_bin_end_o     (comb_bin_end),
      .comb_use_o         (comb_use),
      .comb_slot_o        (comb_user.slot),
      .comb_bin_o         (comb_user.bin),
      .comb_frame_last_o  (comb_user.frame_last),
      .y_re_o             (y_re),
      .y_im_o             (y_im),
      .h_re_o             (h_re),
      .h_im_o             (h_im),
      .weight_mant_o      (beat_mant),
      .shift_z_o          (shift_z),
      .shift_d_o          (shift_d)
  );

  hm_eq_combine #(
      .Build(Build),
      .T    (comb_user_t)
  ) u_combine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (comb_valid),
      .in_user_i     (comb_user),
      .in_bin_start_i(comb_bin_start),
      .in_bin_end_i  (comb_bin_end),
      .in_use_i      (comb_use),
      .y_re_i        (y_re),
      .y_im_i        (y_im),
      .h_re_i        (h_re),
      .h_im_i        (h_im),
      .weight_mant_i (beat_mant),
      .shift_z_i     (shift_z),
      .shift_d_i     (shift_d),
      .out_valid_o   (x_valid),
      .out_user_o    (x_user),
      .x_re_o        (x_re),
      .x_im_o        (x_im),
      .reliability_o (reliability)
  );

  // Symbol buffer
  hm_ram_1r1w #(
      .Depth(RamDepth),
      .Width(EntryWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .wen_i  (x_valid && write_ok[x_user.slot]),
      .waddr_i({x_user.slot, x_user.bin[NMaxLog2-1:0]}),
      .wdata_i({x_re, x_im, reliability}),
      .ren_i  (ram_ren),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  assign alloc = frame_valid && frame_desc.kind == HmFrameData;

  hm_eq_pilots #(
      .desc_t (desc_t),
      .pilot_t(pilot_t)
  ) u_pilots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_slots_i       (cfg_slots_i),
      .alloc_i           (alloc),
      .alloc_slot_i      (alloc_slot),
      .alloc_desc_i      (frame_desc),
      .bin_valid_i       (x_valid && !slot_discard[x_user.slot]),
      .bin_slot_i        (x_user.slot),
      .bin_i             (x_user.bin),
      .x_re_i            (x_re),
      .x_im_i            (x_im),
      .start_i           (pilot_start),
      .start_slot_i      (pilot_slot),
      .pilot_valid_o     (pilot_valid_o),
      .pilot_o           (pilot_o),
      .pilot_desc_valid_o(pilot_desc_valid_o),
      .pilot_desc_o      (pilot_desc_o)
  );

  hm_eq_cuts #(
      .desc_t(desc_t),
      .cut_t (cut_t)
  ) u_cuts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cut_slot_i      (cut_slot_i),
      .frame_valid_i   (frame_valid),
      .frame_desc_i    (frame_desc),
      .frame_discard_o (alloc_discard),
      .query_burst_i   (query_burst),
      .query_hit_o     (query_hit),
      .query_none_o    (query_none),
      .query_last_o    (query_last),
      .cut_valid_i     (cut_valid_i),
      .cut_i           (cut_i),
      .cut_take_o      (cut_take),
      .cut_ignored_o   (cut_ignored_o),
      .issued_i        (issue_end),
      .issued_burst_i  (issue_burst),
      .issued_symbol_i (issue_symbol),
      .issued_replay_i (issue_replay),
      .done_i          (burst_done_o),
      .done_burst_i    (burst_done_id_o),
      .done_replay_i   (burst_done_replay_o),
      .abort_take_i    (start_abort),
      .abort_found_o   (abort_found),
      .abort_burst_o   (abort_burst),
      .abort_last_o    (abort_last),
      .abort_none_o    (abort_none),
      .abort_fallback_o(abort_fallback),
      .abort_replay_o  (abort_replay),
      .abort_cfg_slot_o(abort_cfg_slot)
  );

  hm_eq_slots #(
      .desc_t(desc_t),
      .corr_t(corr_t),
      .cut_t (cut_t)
  ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_slots_i        (cfg_slots_i),
      .frame_valid_i      (frame_valid),
      .frame_desc_i       (frame_desc),
      .alloc_slot_o       (alloc_slot),
      .alloc_discard_i    (alloc_discard),
      .alloc_no_bank_i    (frame_no_bank),
      .ces_credit_i       (ces_credit),
      .ces_credit_replay_i(ces_credit_replay),
      .fill_done_i        (x_valid && x_user.frame_last),
      .fill_slot_i        (x_user.slot),
      .write_ok_o         (write_ok),
      .discard_o          (slot_discard),
      .pilot_start_o      (pilot_start),
      .pilot_slot_o       (pilot_slot),
      .corr_valid_i       (corr_valid_i),
      .corr_i             (corr_i),
      .cut_take_i         (cut_take),
      .cut_i              (cut_i),
      .order_ready_o      (order_ready),
      .order_head_o       (order_head),
      .order_cfg_slot_o   (order_cfg_slot),
      .issue_slot_i       (issue_slot),
      .issue_cfg_slot_o   (issue_cfg_slot),
      .issue_burst_o      (issue_burst),
      .issue_symbol_o     (issue_symbol),
      .issue_replay_o     (issue_replay),
      .start_slot_i       (start_slot),
      .tok_slot_i         (tok_slot),
      .tok_cpe_re_o       (tok_cpe_re),
      .tok_cpe_im_o       (tok_cpe_im),
      .tok_slope_o        (tok_slope),
      .head_slot_i        (head_slot),
      .head_hdr_o         (head_hdr),
      .head_mod_o         (head_mod),
      .head_replay_o      (head_replay),
      .head_cfg_slot_o    (head_cfg_slot),
      .head_discard_o     (head_discard),
      .release_i          (release_slot),
      .release_slot_i     (released_slot),
      .credit_o           (credit_o),
      .credit_replay_o    (credit_replay_o)
  );

  hm_eq_issue #(
      .Build(Build)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_slots_i       (cfg_slots_i),
      .order_head_i      (order_head),
      .head_ready_i      (order_ready),
      .head_cfg_slot_i   (order_cfg_slot),
      .issue_slot_o      (issue_slot),
      .issue_cfg_slot_i  (issue_cfg_slot),
      .abort_found_i     (abort_found),
      .abort_burst_i     (abort_burst),
      .abort_last_i      (abort_last),
      .abort_none_i      (abort_none),
      .abort_fallback_i  (abort_fallback),
      .abort_replay_i    (abort_replay),
      .abort_cfg_slot_i  (abort_cfg_slot),
      .space_i           (space),
      .abort_busy_i      (abort_busy),
      .start_slot_o      (start_slot),
      .start_abort_o     (start_abort),
      .issue_end_o       (issue_end),
      .tok_valid_o       (tok_valid),
      .tok_header_o      (tok_header),
      .tok_data_o        (tok_data),
      .tok_skip_o        (tok_skip),
      .tok_end_o         (tok_end),
      .tok_abort_o       (tok_abort),
      .tok_slot_o        (tok_slot),
      .tok_k_o           (tok_k),
      .tok_abort_hdr_o   (tok_abort_hdr),
      .tok_abort_replay_o(tok_abort_replay),
      .tok_abort_slot_o  (tok_abort_slot),
      .ram_raddr_o       (tok_raddr)
  );

  hm_eq_readout #(
      .rec_t    (rec_t),
      .AddrWidth(AddrWidth)
  ) u_readout (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tok_valid_i        (tok_valid),
      .tok_header_i       (tok_header),
      .tok_data_i         (tok_data),
      .tok_skip_i         (tok_skip),
      .tok_end_i          (tok_end),
      .tok_abort_i        (tok_abort),
      .tok_slot_i         (tok_slot),
      .tok_k_i            (tok_k),
      .tok_cpe_re_i       (tok_cpe_re),
      .tok_cpe_im_i       (tok_cpe_im),
      .tok_slope_i        (tok_slope),
      .tok_abort_hdr_i    (tok_abort_hdr),
      .tok_abort_replay_i (tok_abort_replay),
      .tok_abort_slot_i   (tok_abort_slot),
      .space_o            (space),
      .abort_busy_o       (abort_busy),
      .tok_raddr_i        (tok_raddr),
      .ram_ren_o          (ram_ren),
      .ram_raddr_o        (ram_raddr),
      .ram_rdata_i        (ram_rdata),
      .head_slot_o        (head_slot),
      .head_hdr_i         (head_hdr),
      .head_mod_i         (head_mod),
      .head_replay_i      (head_replay),
      .head_cfg_slot_i    (head_cfg_slot),
      .head_discard_i     (head_discard),
      .release_o          (release_slot),
      .release_slot_o     (released_slot),
      .rec_valid_o        (rec_valid_o),
      .rec_ready_i        (rec_ready_i),
      .rec_o              (rec_o),
      .burst_done_o       (burst_done_o),
      .burst_done_id_o    (burst_done_id_o),
      .burst_done_replay_o(burst_done_replay_o),
      .burst_done_slot_o  (burst_done_slot_o),
      .burst_done_snr_o   (burst_done_snr_o)
  );

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Data frames start only on a ready bank with its weights in place
  a_weights_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      ch_rd_valid_o |-> bank_ready_i[ch_rd_bank_o] && weight_ready[ch_rd_bank_o]);

  // Record stream handshake
  a_rec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
