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

  // The frame scheduler holds two bursts and requests their frames in admission order, so two
  // entries follow it exactly.
  localparam int unsigned NumEntries = 2;
  localparam int unsigned CesFrames = 2;
  localparam int unsigned FrameWidth = HmSymCountWidth + 2;

  typedef logic [FrameWidth-1:0] frames_t;

  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    frames_t frames;
    frames_t taken;
    logic [HmMaxAntennas-1:0] dropped;
  } entry_t;

  entry_t [NumEntries-1:0] entry_q;
  logic [NumEntries-1:0] valid_q;
  logic older_q;
  logic newest_q;
  logic active_q;
  logic take_q;
  logic release_q;
  logic pending_q;
  logic [HmMaxAntennas-1:0] stream_q;

  logic fall;
  logic collecting;
  logic take;
  logic admit;
  logic tail;
  logic cut_live;
  logic current;
  logic [NumEntries-1:0] retire;
  logic head;
  logic [HmMaxAntennas-1:0] live_share;
  logic [HmMaxAntennas-1:0] late_share;
  logic [HmMaxAntennas-1:0] entry_gain;
  logic [HmMaxAntennas-1:0] head_dropped;

  // Classify the events
  assign fall = active_q && !burst_active_i;
  assign collecting = burst_active_i || active_q;
  assign take = req_valid_i && req_ready_i && !req_i.replay;
  assign admit = burst_valid_i && !(&valid_q);
  assign tail = valid_q[older_q] ? !older_q : older_q;
  assign cut_live = cut_valid_i && !cut_i.replay;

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

  // Retire an entry once its last frame is requested or its burst has closed
  // A request raised before a cut is still taken after it, so an entry with a request waiting
  // stays until the take.
  for (genvar e = 0; e < NumEntries; e++) begin : g_retire
    logic waiting;

    assign waiting = req_valid_i && !req_i.replay && (req_i.desc.burst_id == entry_q[e].burst_id);
    assign retire[e] = valid_q[e] && (((entry_q[e].taken >= entry_q[e].frames) && !waiting) ||
        (burst_done_i && (done_burst_id_i == entry_q[e].burst_id)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      older_q  <= 1'b0;
      newest_q <= 1'b0;
      entry_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        // Count the live frames requested for the entry
        if (take && valid_q[e] && (req_i.desc.burst_id == entry_q[e].burst_id)) begin
          entry_q[e].taken <= entry_q[e].taken + frames_t'(1);
        end

        // Shorten a cut burst as the scheduler does
        if (cut_live && valid_q[e] && (cut_i.burst_id == entry_q[e].burst_id)) begin
          if (cut_i.none_valid) begin
            entry_q[e].frames <= '0;
          end else if (frames_t'(cut_i.last_valid) + frames_t'(CesFrames + 1) <
                       entry_q[e].frames) begin
            entry_q[e].frames <= frames_t'(cut_i.last_valid) + frames_t'(CesFrames + 1);
          end
        end

        // Add the flags of its own burst to the newest entry
        if (valid_q[e] && (e == 32'(newest_q))) begin
          entry_q[e].dropped <= entry_q[e].dropped | entry_gain;
        end

        if (retire[e]) begin
          valid_q[e] <= 1'b0;
        end
      end

      // Step the age pointer past a retired oldest entry
      if (retire[older_q] || (!valid_q[older_q] && valid_q[!older_q])) begin
        older_q <= !older_q;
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
  assign head = valid_q[older_q] ? older_q : !older_q;
  assign head_dropped = entry_q[head].dropped | ((head == newest_q) ? entry_gain : '0);
  assign frame_drop_o = valid_q[head] ? head_dropped : (ant_dropped_i | ant_late_i);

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

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // The scheduler never holds more than two bursts
  a_admit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_i |-> !(&valid_q));

  // Requests name a waiting burst, the oldest one first
  a_take_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> valid_q[older_q] && (req_i.desc.burst_id == entry_q[older_q].burst_id));

  // An entry's set only grows
  for (genvar e = 0; e < NumEntries; e++) begin : g_check
    a_set_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[e] && !retire[e] && !(admit && tail == 1'(e)) |=>
        (($past(
        entry_q[e].dropped
    ) & ~entry_q[e].dropped) == '0));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
