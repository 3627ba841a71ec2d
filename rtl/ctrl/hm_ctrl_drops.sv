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
    output logic   [ HmMaxAntennas-1:0] frame_drop_o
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
    logic closed;
    logic [HmMaxAntennas-1:0] dropped;
  } entry_t;

  entry_t [NumEntries-1:0] entry_q;
  logic [NumEntries-1:0] valid_q;
  logic older_q;
  logic active_q;

  logic fall;
  logic take;
  logic admit;
  logic tail;
  logic cut_live;
  logic [NumEntries-1:0] retire;
  logic head;

  // Classify the events
  assign fall = active_q && !burst_active_i;
  assign take = req_valid_i && req_ready_i && !req_i.replay;
  assign admit = burst_valid_i && !(&valid_q);
  assign tail = valid_q[older_q] ? !older_q : older_q;
  assign cut_live = cut_valid_i && !cut_i.replay;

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
      active_q <= 1'b0;
    end else begin
      active_q <= burst_active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= 1'b0;
      entry_q <= '0;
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

        // Freeze the drop set of every waiting burst when the activity ends
        if (fall && valid_q[e] && !entry_q[e].closed) begin
          entry_q[e].closed  <= 1'b1;
          entry_q[e].dropped <= ant_dropped_i;
        end

        if (retire[e]) begin
          valid_q[e] <= 1'b0;
        end
      end

      // Step the age pointer past a retired oldest entry
      if (retire[older_q] || (!valid_q[older_q] && valid_q[!older_q])) begin
        older_q <= !older_q;
      end

      // Take a newly admitted burst
      if (admit) begin
        valid_q[tail] <= 1'b1;
        entry_q[tail].burst_id <= burst_i.burst_id;
        entry_q[tail].frames <= frames_t'(cfg_slots_i[burst_i.slot].num_symbols) +
            frames_t'(CesFrames);
        entry_q[tail].taken <= '0;
        entry_q[tail].closed <= 1'b0;
        entry_q[tail].dropped <= '0;
      end
    end
  end

  // Give the scheduler the drop set of the burst whose frames it requests next
  assign head = valid_q[older_q] ? older_q : !older_q;
  assign frame_drop_o = (valid_q[head] && entry_q[head].closed) ? entry_q[head].dropped :
      ant_dropped_i;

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

  // A closed entry keeps its set until it retires
  for (genvar e = 0; e < NumEntries; e++) begin : g_check
    a_closed_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[e] && entry_q[e].closed && !retire[e] |=> $stable(
        entry_q[e].dropped
    ));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
