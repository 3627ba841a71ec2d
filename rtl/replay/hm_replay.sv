// Block-processing replay store

module hm_replay
  import hm_pkg::*;
  import hm_replay_pkg::*;
#(
    parameter hm_build_t Build   = HmBuildDefault,
    parameter type       burst_t = hm_burst_t,
    parameter type       cut_t   = hm_cut_t,
    parameter type       req_t   = hm_frame_req_t,
    parameter type       beat_t  = hm_frame_beat_t,
    parameter type       desc_t  = hm_desc_t,
    parameter type       abort_t = hm_replay_abort_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  hm_cfg_slots_t                            cfg_slots_i,
    input  logic          [HmReplayTimeoutWidth-1:0] replay_timeout_i,
    input  logic                                     burst_valid_i,
    input  burst_t                                   burst_i,
    input  logic                                     cut_valid_i,
    input  cut_t                                     cut_i,
    input  logic                                     live_beat_valid_i,
    input  beat_t                                    live_beat_i,
    input  logic                                     live_desc_valid_i,
    input  desc_t                                    live_desc_i,
    input  logic                                     final_valid_i,
    input  desc_t                                    final_i,
    output logic          [   HmReplayFreeWidth-1:0] store_free_o,
    output logic                                     replay_pending_o,
    output logic                                     offer_valid_o,
    output req_t                                     offer_o,
    input  logic                                     req_valid_i,
    output logic                                     req_ready_o,
    input  req_t                                     req_i,
    output logic                                     beat_valid_o,
    output beat_t                                    beat_o,
    output logic                                     desc_valid_o,
    output desc_t                                    desc_o,
    output logic                                     abort_valid_o,
    output abort_t                                   abort_o
);

  localparam int unsigned Depth = Build.replay_depth;
  localparam int unsigned AddrWidth = hm_pkg::hm_clog2(Depth);
  localparam int unsigned TableDepth = Depth / HmReplayMinFrame;
  localparam int unsigned TableWidth = hm_pkg::hm_clog2(TableDepth);
  localparam int unsigned WordWidth = 2 * HmSampleWidth;
  localparam int unsigned TimeWordWidth = HmTimeWidth + HmMaxAntennas;

  hm_replay_entries_t entries;
  logic [HmReplayEntryWidth-1:0] head;
  logic release_head;
  logic written_valid;
  logic [HmReplayEntryWidth-1:0] written_entry;
  logic [HmBurstIdWidth-1:0] written_burst;
  logic [HmFrameIdxWidth-1:0] written_frame;
  logic recorded_valid;
  logic [HmReplayEntryWidth-1:0] recorded_entry;
  logic [HmBurstIdWidth-1:0] recorded_burst;
  logic [HmFrameIdxWidth-1:0] recorded_frame;
  logic store_wen;
  logic [AddrWidth-1:0] store_waddr;
  logic [WordWidth-1:0] store_wdata;
  logic store_ren;
  logic [AddrWidth-1:0] store_raddr;
  logic [WordWidth-1:0] store_rdata;
  logic time_wen;
  logic [TableWidth-1:0] time_waddr;
  logic [TimeWordWidth-1:0] time_wdata;
  logic time_ren;
  logic [TableWidth-1:0] time_raddr;
  logic [TimeWordWidth-1:0] time_rdata;
  logic freq_wen;
  logic [TableWidth-1:0] freq_waddr;
  logic [HmFreqWidth-1:0] freq_wdata;
  logic freq_ren;
  logic [TableWidth-1:0] freq_raddr;
  logic [HmFreqWidth-1:0] freq_rdata;
  logic written_match;
  logic recorded_match;

  // Drop frame reports whose entry has been reused
  assign written_match  = written_valid && entries[written_entry].burst_id == written_burst;
  assign recorded_match = recorded_valid && entries[recorded_entry].burst_id == recorded_burst;

  // Entries and free space
  hm_replay_alloc #(
      .Build  (Build),
      .burst_t(burst_t),
      .cut_t  (cut_t)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_slots_i     (cfg_slots_i),
      .burst_valid_i   (burst_valid_i),
      .burst_i         (burst_i),
      .cut_valid_i     (cut_valid_i),
      .cut_i           (cut_i),
      .written_valid_i (written_match),
      .written_entry_i (written_entry),
      .written_frame_i (written_frame),
      .recorded_valid_i(recorded_match),
      .recorded_entry_i(recorded_entry),
      .recorded_frame_i(recorded_frame),
      .release_i       (release_head),
      .entries_o       (entries),
      .head_o          (head),
      .store_free_o    (store_free_o),
      .replay_pending_o(replay_pending_o)
  );

  // Live pass into the store
  hm_replay_writer #(
      .Build (Build),
      .beat_t(beat_t),
      .desc_t(desc_t)
  ) u_writer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entries_i        (entries),
      .live_beat_valid_i(live_beat_valid_i),
      .live_beat_i      (live_beat_i),
      .live_desc_valid_i(live_desc_valid_i),
      .live_desc_i      (live_desc_i),
      .final_valid_i    (final_valid_i),
      .final_i          (final_i),
      .store_wen_o      (store_wen),
      .store_waddr_o    (store_waddr),
      .store_wdata_o    (store_wdata),
      .time_wen_o       (time_wen),
      .time_waddr_o     (time_waddr),
      .time_wdata_o     (time_wdata),
      .freq_wen_o       (freq_wen),
      .freq_waddr_o     (freq_waddr),
      .freq_wdata_o     (freq_wdata),
      .written_valid_o  (written_valid),
      .written_entry_o  (written_entry),
      .written_burst_o  (written_burst),
      .written_frame_o  (written_frame),
      .recorded_valid_o (recorded_valid),
      .recorded_entry_o (recorded_entry),
      .recorded_burst_o (recorded_burst),
      .recorded_frame_o (recorded_frame)
  );

  // Replay offers and frames
  hm_replay_reader #(
      .Build  (Build),
      .req_t  (req_t),
      .beat_t (beat_t),
      .desc_t (desc_t),
      .abort_t(abort_t)
  ) u_reader (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entries_i       (entries),
      .head_i          (head),
      .replay_timeout_i(replay_timeout_i),
      .release_o       (release_head),
      .offer_valid_o   (offer_valid_o),
      .offer_o         (offer_o),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_i           (req_i),
      .time_ren_o      (time_ren),
      .time_raddr_o    (time_raddr),
      .time_rdata_i    (time_rdata),
      .freq_ren_o      (freq_ren),
      .freq_raddr_o    (freq_raddr),
      .freq_rdata_i    (freq_rdata),
      .store_ren_o     (store_ren),
      .store_raddr_o   (store_raddr),
      .store_rdata_i   (store_rdata),
      .beat_valid_o    (beat_valid_o),
      .beat_o          (beat_o),
      .desc_valid_o    (desc_valid_o),
      .desc_o          (desc_o),
      .abort_valid_o   (abort_valid_o),
      .abort_o         (abort_o)
  );

  // Sample store
  hm_ram_1r1w #(
      .Depth(Depth),
      .Width(WordWidth)
  ) u_store (
      .clk_i  (clk_i),
      .wen_i  (store_wen),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .ren_i  (store_ren),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  // Frame time and antenna table
  hm_ram_1r1w #(
      .Depth(TableDepth),
      .Width(TimeWordWidth)
  ) u_time_table (
      .clk_i  (clk_i),
      .wen_i  (time_wen),
      .waddr_i(time_waddr),
      .wdata_i(time_wdata),
      .ren_i  (time_ren),
      .raddr_i(time_raddr),
      .rdata_o(time_rdata)
  );

  // Frame frequency table
  hm_ram_1r1w #(
      .Depth(TableDepth),
      .Width(HmFreqWidth)
  ) u_freq_table (
      .clk_i  (clk_i),
      .wen_i  (freq_wen),
      .waddr_i(freq_waddr),
      .wdata_i(freq_wdata),
      .ren_i  (freq_ren),
      .raddr_i(freq_raddr),
      .rdata_o(freq_rdata)
  );

`ifndef SYNTHESIS
  // Enable the checks from the first edge after reset. The flag is set up by
  // its declaration because the first evaluation samples the power-up state.
  /* verilator lint_off PROCASSINIT */
  logic checks_on_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  // The reader never meets a frame that is still being written
  a_read_ready_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      store_ren |-> entries[head].state == EntryReady || entries[head].state == EntryDropped);
  // Inputs are known outside reset
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      !$isunknown({burst_valid_i, cut_valid_i, live_beat_valid_i, live_desc_valid_i,
                   final_valid_i, req_valid_i}));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
