// FFT output cancel beyond a cut

module hm_fft_cancel
  import hm_pkg::*;
#(
    parameter type burst_t = hm_burst_t,
    parameter type cut_t   = hm_cut_t,
    parameter type desc_t  = hm_desc_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   burst_valid_i,
    // Only the identity of a burst is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_t burst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   cut_valid_i,
    input  cut_t   cut_i,
    input  logic   start_i,
    // Only the identity, kind and context of a frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t  start_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   cancel_o
);

  // Four records cover every burst with a frame in the transform, because burst ids count
  // admissions and each admission follows a training block longer than a frame.
  localparam int unsigned NumRecords = 4;
  localparam int unsigned RecordWidth = 2;

  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic none_valid;
    logic [HmSymIdxWidth-1:0] last_valid;
  } limit_t;

  limit_t [NumRecords-1:0] limit_q;
  logic [RecordWidth-1:0] admit_index;
  logic [RecordWidth-1:0] cut_index;
  logic [RecordWidth-1:0] frame_index;
  limit_t held;
  limit_t frame_limit;
  logic frame_beyond;
  logic cut_hit;
  logic cut_same;

  assign admit_index = RecordWidth'(burst_i.burst_id);
  assign cut_index = RecordWidth'(cut_i.burst_id);
  assign held = limit_q[cut_index];
  assign cut_hit = cut_valid_i && !cut_i.replay;
  assign cut_same = held.valid && held.burst_id == cut_i.burst_id &&
      !(burst_valid_i && admit_index == cut_index);

  // Clear a record at admission and keep the tightest live cut of its burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      if (burst_valid_i) begin
        limit_q[admit_index].valid <= 1'b0;
      end
      if (cut_hit) begin
        limit_q[cut_index].valid <= 1'b1;
        limit_q[cut_index].burst_id <= cut_i.burst_id;
        limit_q[cut_index].none_valid <= cut_i.none_valid || (cut_same && held.none_valid);
        limit_q[cut_index].last_valid     <= (cut_same && held.last_valid < cut_i.last_valid) ?
            held.last_valid : cut_i.last_valid;
      end
    end
  end

  // Cancel a live data frame beyond its burst's cut, or the CES2 frame of a burst cut with
  // none valid, as its output starts. CES1 always leaves, because the scheduler counts it on
  // its way to hm_chest until its descriptor leaves.
  assign frame_index = RecordWidth'(start_desc_i.burst_id);
  assign frame_limit = limit_q[frame_index];
  assign frame_beyond = (start_desc_i.kind == HmFrameData) ?
      (frame_limit.none_valid || start_desc_i.symbol > frame_limit.last_valid) :
      (start_desc_i.kind == HmFrameCes2 && frame_limit.none_valid);
  assign cancel_o = start_i && !start_desc_i.replay && frame_limit.valid &&
      frame_limit.burst_id == start_desc_i.burst_id && frame_beyond;

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Record of the last cut, checked in the next clock
  logic cut_seen_q;
  logic cut_tighten_q;
  logic [RecordWidth-1:0] cut_index_q;
  logic [HmBurstIdWidth-1:0] cut_burst_q;
  logic held_none_q;
  logic [HmSymIdxWidth-1:0] held_last_q;
  limit_t kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q    <= 1'b0;
      cut_tighten_q <= 1'b0;
      cut_index_q   <= '0;
      cut_burst_q   <= '0;
      held_none_q   <= 1'b0;
      held_last_q   <= '0;
    end else begin
      cut_seen_q    <= cut_hit;
      cut_tighten_q <= cut_hit && cut_same;
      cut_index_q   <= cut_index;
      cut_burst_q   <= cut_i.burst_id;
      held_none_q   <= held.none_valid;
      held_last_q   <= held.last_valid;
    end
  end

  assign kept = limit_q[cut_index_q];

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // A live cut is kept for its burst, and a second cut never loosens the limit
  a_cut_kept :
  assert property (@(posedge clk_i) disable iff (checks_off)
      cut_seen_q |-> kept.valid && kept.burst_id == cut_burst_q);
  a_cut_tightens :
  assert property (@(posedge clk_i) disable iff (checks_off)
      cut_tighten_q |-> kept.none_valid ||
      (!held_none_q && kept.last_valid <= held_last_q));

  // Only a live frame whose output starts is cancelled, and never a CES1 frame
  a_cancel_live :
  assert property (@(posedge clk_i) disable iff (checks_off)
      cancel_o |-> start_i && !start_desc_i.replay);
  a_cancel_not_ces1 :
  assert property (@(posedge clk_i) disable iff (checks_off)
      cancel_o |-> start_desc_i.kind != HmFrameCes1);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
