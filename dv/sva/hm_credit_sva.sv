// Frame credit conservation checks

module hm_credit_sva
  import hm_pkg::*;
#(
    localparam int unsigned NumSlots    = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth   = hm_clog2(NumSlots),
    localparam int unsigned TallyWidth  = 5,
    localparam int unsigned CreditWidth = hm_clog2(NumSlots + 1),
    localparam int unsigned OwedWidth   = hm_clog2(NumSlots + 2),
    localparam int unsigned Bursts      = 2 ** HmBurstIdWidth
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          take,
    input logic                          take_replay,
    input logic                          drop,
    input logic                          cancel,
    input logic     [   CreditWidth-1:0] sched_credits,
    input logic     [   CreditWidth-1:0] sched_live,
    input logic     [   CreditWidth-1:0] sched_replay,
    input logic                          credit,
    input logic                          credit_replay,
    input logic                          arrive_data,
    input logic                          arrive_replay,
    input logic     [     SlotWidth-1:0] arrive_slot,
    input logic                          ces_credit,
    input logic                          ces_credit_replay,
    input logic     [      NumSlots-1:0] slot_free,
    input logic     [     OwedWidth-1:0] owed_live,
    input logic     [     OwedWidth-1:0] owed_replay,
    input logic                          alloc_found,
    input logic                          live_credit_ok,
    input logic                          replay_credit_ok,
    input logic                          admit,
    input logic     [HmBurstIdWidth-1:0] admit_burst,
    input logic                          cut_valid,
    // Only the identity and limit of a cut and of a frame are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hm_cut_t                       cut,
    input logic                          cancel_now,
    input hm_desc_t                      cancel_desc
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Frames between the scheduler and hm_eq by context. A live frame dropped
  // or cancelled in the transform leaves the count there.
  logic [TallyWidth-1:0] transit_live_q;
  logic [TallyWidth-1:0] transit_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transit_live_q   <= '0;
      transit_replay_q <= '0;
    end else begin
      transit_live_q <= transit_live_q + TallyWidth'(take && !take_replay)
          - TallyWidth'(arrive_data && !arrive_replay) - TallyWidth'(ces_credit && !ces_credit_replay)
          - TallyWidth'(drop) - TallyWidth'(cancel);
      transit_replay_q <= transit_replay_q + TallyWidth'(take && take_replay)
          - TallyWidth'(arrive_data && arrive_replay) - TallyWidth'(ces_credit && ces_credit_replay);
    end
  end

  // Context of the frame in each slot
  logic [NumSlots-1:0] slot_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_replay_q <= '0;
    end else if (arrive_data) begin
      slot_replay_q[arrive_slot] <= arrive_replay;
    end
  end

  logic [TallyWidth-1:0] held_live;
  logic [TallyWidth-1:0] held_replay;
  logic [TallyWidth-1:0] live_tally;
  logic [TallyWidth-1:0] replay_tally;

  always_comb begin
    held_live   = '0;
    held_replay = '0;
    for (int s = 0; s < NumSlots; s++) begin
      held_live   = held_live + TallyWidth'(!slot_free[s] && !slot_replay_q[s]);
      held_replay = held_replay + TallyWidth'(!slot_free[s] && slot_replay_q[s]);
    end
  end

  assign live_tally   = transit_live_q + held_live + TallyWidth'(owed_live);
  assign replay_tally = transit_replay_q + held_replay + TallyWidth'(owed_replay);

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  a_credit_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      TallyWidth'(sched_credits) + live_tally + replay_tally == TallyWidth'(NumSlots));

  a_live_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) TallyWidth'(sched_live) == live_tally);

  a_replay_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      TallyWidth'(sched_replay) == replay_tally);

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      sched_live <= CreditWidth'(HmSymbolCredits) && sched_replay <= CreditWidth'(HmReplayCredits));

  a_take_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      take |-> sched_credits != '0 && (take_replay ? sched_replay < CreditWidth'(HmReplayCredits) :
      sched_live < CreditWidth'(HmSymbolCredits)));

  a_credit_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      credit |-> (credit_replay ? sched_replay != '0 : sched_live != '0));

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) arrive_data |-> alloc_found);

  // A frame of either context below its limit always finds a free credit
  a_live_never_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      sched_live < CreditWidth'(HmSymbolCredits) |-> live_credit_ok);

  a_replay_never_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      sched_replay < CreditWidth'(HmReplayCredits) |-> replay_credit_ok);
  /* verilator lint_on SYNCASYNCNET */

  // Tightest live cut of every burst since its admission
  logic [Bursts-1:0] cut_seen_q;
  logic [Bursts-1:0] cut_none_q;
  logic [Bursts-1:0][HmSymIdxWidth-1:0] cut_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q <= '0;
      cut_none_q <= '0;
      cut_last_q <= '0;
    end else begin
      if (admit) begin
        cut_seen_q[admit_burst] <= 1'b0;
      end
      if (cut_valid && !cut.replay) begin
        cut_seen_q[cut.burst_id] <= 1'b1;
        if (!cut_seen_q[cut.burst_id]) begin
          cut_none_q[cut.burst_id] <= cut.none_valid;
          cut_last_q[cut.burst_id] <= cut.last_valid;
        end else begin
          cut_none_q[cut.burst_id] <= cut_none_q[cut.burst_id] || cut.none_valid;
          if (cut.last_valid < cut_last_q[cut.burst_id]) begin
            cut_last_q[cut.burst_id] <= cut.last_valid;
          end
        end
      end
    end
  end

  // The transform cancels only a live data frame beyond a cut of its own burst, or the CES2
  // frame of a burst cut with none valid, so no valid symbol is lost there
  /* verilator lint_off SYNCASYNCNET */
  a_cancel_beyond_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      cancel_now |-> !cancel_desc.replay && cut_seen_q[cancel_desc.burst_id] &&
      ((cancel_desc.kind == HmFrameData && (cut_none_q[cancel_desc.burst_id] ||
      cancel_desc.symbol > cut_last_q[cancel_desc.burst_id])) ||
      (cancel_desc.kind == HmFrameCes2 && cut_none_q[cancel_desc.burst_id])));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_top hm_credit_sva u_credit_sva (
    .clk_i            (clk),
    .rst_ni           (rst_core_n),
    .take             (u_fft.u_sched.take),
    .take_replay      (u_fft.u_sched.req_q.replay),
    .drop             (u_fft.u_sched.frame_drop_i),
    .cancel           (u_fft.u_sched.frame_cancel_i),
    .sched_credits    (u_fft.u_sched.credits_q),
    .sched_live       (u_fft.u_sched.live_held_q),
    .sched_replay     (u_fft.u_sched.replay_held_q),
    .credit           (credit),
    .credit_replay    (credit_replay),
    .arrive_data      (u_eq.u_slots.alloc),
    .arrive_replay    (u_eq.u_slots.frame_desc_i.replay),
    .arrive_slot      (u_eq.u_slots.alloc_slot_o),
    .ces_credit       (u_eq.ces_credit),
    .ces_credit_replay(u_eq.ces_credit_replay),
    .slot_free        (u_eq.u_slots.free),
    .owed_live        (u_eq.u_slots.live_credits_q),
    .owed_replay      (u_eq.u_slots.replay_credits_q),
    .alloc_found      (u_eq.u_slots.alloc_found),
    .live_credit_ok   (u_fft.u_sched.live_credit_ok),
    .replay_credit_ok (u_fft.u_sched.replay_credit_ok),
    .admit            (u_fft.burst_valid_i),
    .admit_burst      (u_fft.burst_i.burst_id),
    .cut_valid        (u_fft.cut_valid_i),
    .cut              (u_fft.cut_i),
    .cancel_now       (u_fft.u_cancel.cancel_o),
    .cancel_desc      (u_fft.u_cancel.start_desc_i)
);
