// Frame drop sets

module hm_ctrl_drops
  import hm_pkg::*;
#(
    parameter type cfg_t   = hm_cfg_t,
    parameter type burst_t = hm_burst_t,
    parameter type cut_t   = hm_cut_t,
    parameter type req_t   = hm_frame_req_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_t   [    HmNumSlots-1:0] cfg_slots_i,
    input  logic                        burst_active_i,
    input  logic   [ HmMaxAntennas-1:0] ant_dropped_i,
    input  logic   [ HmMaxAntennas-1:0] ant_late_i,
    input  logic                        take_i,
    input  logic                        release_i,
    input  logic                        burst_valid_i,
    // Only the identity and slot of a burst are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_t                      burst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        cut_valid_i,
    input  cut_t                        cut_i,
    input  logic                        req_valid_i,
    input  logic                        req_ready_i,
    // Only the context and identity of a request are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                        req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        burst_done_i,
    input  logic   [HmBurstIdWidth-1:0] done_burst_id_i,
    output logic                        burst_start_o,
    output logic   [ HmMaxAntennas-1:0] frame_drop_o,
    output logic   [ HmMaxAntennas-1:0] stream_drop_o
);

  // The frame scheduler keeps one entry per open burst and requests their frames in admission
  // order, so a queue of the same depth follows it exactly.
  localparam int unsigned NumEntries = HmMaxOpenBursts;
  localparam int unsigned IndexWidth = hm_clog2(NumEntries);
  localparam int unsigned CountWidth = hm_clog2(NumEntries + 1);
  localparam int unsigned CesFrames = 2;
  localparam int unsigned FrameWidth = HmSymCountWidth + 2;

  typedef logic [FrameWidth-1:0] frames_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    frames_t frames;
    frames_t taken;
    logic [HmMaxAntennas-1:0] dropped;
  } entry_t;

  entry_t [NumEntries-1:0] entry_q;
  logic [NumEntries-1:0] valid_q;
  logic [CountWidth-1:0] count_q;
  index_t older_q;
  index_t newest_q;
  logic active_q;
  logic take_q;
  logic release_q;
  logic pending_q;
  logic [HmMaxAntennas-1:0] stream_q;

  logic fall;
  logic collecting;
  logic take;
  logic admit;
  index_t tail;
  index_t last;
  logic last_drop;
  logic cut_live;
  logic current;
  logic [NumEntries-1:0] cut_match;
  logic retire;
  logic head_waiting;
  logic [HmMaxAntennas-1:0] live_share;
  logic [HmMaxAntennas-1:0] late_share;
  logic [HmMaxAntennas-1:0] entry_gain;
  logic [HmMaxAntennas-1:0] head_dropped;

  // Classify the events
  assign fall = active_q && !burst_active_i;
  assign collecting = burst_active_i || active_q;
  assign take = req_valid_i && req_ready_i && !req_i.replay;
  assign cut_live = cut_valid_i && !cut_i.replay;

  // Match a live cut against every entry
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      cut_match[e] = cut_live && valid_q[e] && (entry_q[e].burst_id == cut_i.burst_id);
    end
  end

  // Remove the newest entry when a cut leaves it without frames, as the scheduler does
  assign last = older_q + IndexWidth'(count_q - 1'b1);
  assign last_drop = cut_match[last] && cut_i.none_valid && (last != older_q);

  // Admit behind the newest entry, or in place of a removed one
  assign tail = last_drop ? last : older_q + IndexWidth'(count_q);
  assign admit = burst_valid_i && ((count_q != CountWidth'(NumEntries)) || last_drop);

  // Line the candidate events up with the registered admission
  // burst_valid_i leaves the sequencer one clock after its admit, so the take and release of
  // the same clock are registered too, and a take in the admit clock then sets the pending flag
  // in the clock in which the admission clears it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      take_q    <= 1'b0;
      release_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      active_q  <= burst_active_i;
      take_q    <= take_i;
      release_q <= release_i;
      pending_q <= take_q || (pending_q && !release_q && !burst_valid_i);
    end
  end

  // The burst admitted last takes the late flags until its activity ends, and the drop flags
  // while no newer candidate waits, whose drops belong to that candidate
  assign current = !pending_q;
  assign late_share = collecting ? ant_late_i : '0;
  assign live_share = (collecting && current) ? ant_dropped_i : '0;
  assign entry_gain = late_share | live_share;

  // Retire the oldest entry once its last frame is requested
  // A request raised before a cut is still taken after it, so an entry with a request waiting
  // stays until the take.
  assign head_waiting = req_valid_i && !req_i.replay &&
      (req_i.desc.burst_id == entry_q[older_q].burst_id);
  assign retire = valid_q[older_q] && (entry_q[older_q].taken >= entry_q[older_q].frames) &&
      !head_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      count_q  <= '0;
      older_q  <= '0;
      newest_q <= '0;
      entry_q  <= '0;
    end else begin
      count_q <= count_q + CountWidth'(admit) - CountWidth'(retire) - CountWidth'(last_drop);

      for (int unsigned e = 0; e < NumEntries; e++) begin
        // Count the live frames requested for the entry
        if (take && valid_q[e] && (req_i.desc.burst_id == entry_q[e].burst_id)) begin
          entry_q[e].taken <= entry_q[e].taken + frames_t'(1);
        end

        // Shorten a cut burst as the scheduler does
        if (cut_match[e]) begin
          if (cut_i.none_valid) begin
            entry_q[e].frames <= '0;
          end else if (frames_t'(cut_i.last_valid) + frames_t'(CesFrames + 1) <
                       entry_q[e].frames) begin
            entry_q[e].frames <= frames_t'(cut_i.last_valid) + frames_t'(CesFrames + 1);
          end
        end

        // End a closed burst where it waits
        // hm_eq closes a burst only after its last frame has been requested, so a close finds no
        // entry at the top level. One that does empties the entry, which leaves at the head.
        if (valid_q[e] && burst_done_i && (done_burst_id_i == entry_q[e].burst_id)) begin
          entry_q[e].frames <= '0;
        end

        // Add the flags of its own burst to the newest entry
        if (valid_q[e] && (e == 32'(newest_q))) begin
          entry_q[e].dropped <= entry_q[e].dropped | entry_gain;
        end
      end

      // Step past the retired oldest entry
      if (retire) begin
        valid_q[older_q] <= 1'b0;
        older_q <= older_q + 1'b1;
      end

      if (last_drop) begin
        valid_q[last] <= 1'b0;
      end

      // Take a newly admitted burst with the flags of its own drop period
      if (admit) begin
        valid_q[tail] <= 1'b1;
        newest_q <= tail;
        entry_q[tail].burst_id <= burst_i.burst_id;
        entry_q[tail].frames <= frames_t'(cfg_slots_i[burst_i.slot].num_symbols) +
            frames_t'(CesFrames);
        entry_q[tail].taken <= '0;
        entry_q[tail].dropped <= ant_dropped_i | ant_late_i;
      end
    end
  end

  // Keep the streamed burst's set for the antenna-loss cut until its activity ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
    end else if (admit) begin
      stream_q <= ant_dropped_i | ant_late_i;
    end else if (fall) begin
      stream_q <= '0;
    end else begin
      stream_q <= stream_q | entry_gain;
    end
  end

  // Give the scheduler the drop set of the burst whose frames it requests next
  // A set that covers the burst's mask is passed on as it is. Every frame keeps its lanes, and
  // the transform replaces the set of a kept frame by the one at its last sample.
  assign head_dropped = entry_q[older_q].dropped | ((older_q == newest_q) ? entry_gain : '0);
  assign frame_drop_o = valid_q[older_q] ? head_dropped : (ant_dropped_i | ant_late_i);

  // Show a newly admitted burst its own starting set in its admission clock
  // The sequencer checks the new record in this clock, one clock before stream_q is loaded, and
  // the old set still holds the earlier burst's clip drops.
  always_comb begin
    if (!burst_active_i) begin
      stream_drop_o = '0;
    end else if (admit) begin
      stream_drop_o = ant_dropped_i | ant_late_i;
    end else begin
      stream_drop_o = stream_q | entry_gain;
    end
  end

  assign burst_start_o = take_q;

  // Wrap the entry indices as a power of two
  if (NumEntries != (1 << IndexWidth)) begin : g_entry_wrap
    $error("hm_ctrl_drops needs a power-of-two number of entries");
  end

`ifndef SYNTHESIS
  // Hold the checks off in reset and at time zero, where the state is random
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Every admission finds an entry, and the count follows the entries
  a_admit_room :
  assert property (@(posedge clk_i) disable iff (checks_off) burst_valid_i |-> admit);
  a_entry_count :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'($countones(valid_q)) == 32'(count_q));

  // Requests name a waiting burst, the oldest one first
  a_take_known :
  assert property (@(posedge clk_i) disable iff (checks_off)
      take |-> valid_q[older_q] && (req_i.desc.burst_id == entry_q[older_q].burst_id));

  // An entry's set only grows
  for (genvar e = 0; e < NumEntries; e++) begin : g_check
    a_set_grows :
    assert property (@(posedge clk_i) disable iff (checks_off)
        valid_q[e] && !(admit && tail == IndexWidth'(e)) |=>
        (($past(
        entry_q[e].dropped
    ) & ~entry_q[e].dropped) == '0));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
