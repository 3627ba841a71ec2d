// Antenna ingress
module hm_ingress
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build      = HmBuildDefault,
    parameter  type         sample_t   = hm_sample_t,
    localparam int unsigned NumAnt     = Build.num_antennas,
    localparam int unsigned AxisWidth  = 2 * HmAdcWidth,
    localparam int unsigned StallWidth = 16,
    localparam int unsigned ClipWidth  = 12,
    localparam int unsigned PowerWidth = 16,
    localparam int unsigned StepWidth  = 4
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  hm_cfg_slots_t                                    cfg_slots_i,
    input  logic          [HmSlotWidth-1:0]                  active_slot_i,
    input  logic          [     NumAnt-1:0]                  s_tvalid_i,
    output logic          [     NumAnt-1:0]                  s_tready_o,
    input  logic          [     NumAnt-1:0][  AxisWidth-1:0] s_tdata_i,
    input  logic                                             burst_active_i,
    input  logic                                             burst_start_i,
    input  logic          [ StallWidth-1:0]                  stall_timeout_i,
    input  logic          [  ClipWidth-1:0]                  clip_limit_i,
    input  logic                                             agc_enable_i,
    input  logic          [ PowerWidth-1:0]                  agc_target_i,
    input  logic          [  StepWidth-1:0]                  agc_step_i,
    output logic                                             smp_valid_o,
    output sample_t                                          smp_o,
    output logic          [ HmAgcWidth-1:0]                  agc_gain_o,
    output logic          [     NumAnt-1:0]                  ant_late_o,
    output logic          [     NumAnt-1:0]                  ant_stalled_o,
    output logic          [     NumAnt-1:0]                  ant_dropped_o,
    output logic          [     NumAnt-1:0][HmTimeWidth-1:0] drop_time_o,
    output logic          [     NumAnt-1:0]                  drop_whole_o,
    output logic          [     NumAnt-1:0]                  clip_event_o,
    output logic          [     NumAnt-1:0][ PowerWidth-1:0] power_o
);
  localparam int unsigned LaneDepth = 16;
  localparam int unsigned LaneCountWidth = hm_clog2(LaneDepth + 1);
  localparam int unsigned StampWidth = 8;
  localparam int unsigned AntWidth = hm_clog2(NumAnt);
  localparam int unsigned AgeWidth = StampWidth + 1;
  localparam logic [StallWidth-1:0] StallMax = '1;

  // A head is due for its vector once it has waited the join skew after reaching the lane
  localparam int unsigned JoinSkew = 4;
  localparam int unsigned LaneLatency = 3;
  localparam logic [StampWidth-1:0] DueAge = StampWidth'(JoinSkew + LaneLatency);

  // A late head this old can no longer pair with a vector that starts on time
  localparam logic [StampWidth-1:0] StaleAge = StampWidth'(JoinSkew + LaneLatency + 2);

  typedef logic [AxisWidth-1:0] axis_word_t;
  typedef logic [StampWidth-1:0] stamp_t;

  typedef struct packed {
    stamp_t     stamp;
    axis_word_t data;
  } lane_word_t;

  // Active configuration
  hm_cfg_t cfg_active;
  logic [NumAnt-1:0] active_mask;
  logic [NumAnt-1:0] mask_q;
  logic [NumAnt-1:0] mask_before_q;

  // Lanes
  stamp_t tick_q;
  logic [NumAnt-1:0] skid_ready;
  logic [NumAnt-1:0] skid_valid;
  lane_word_t [NumAnt-1:0] skid_data;
  logic [NumAnt-1:0] fifo_ready;
  logic [NumAnt-1:0] fifo_valid;
  lane_word_t [NumAnt-1:0] fifo_data;
  logic [NumAnt-1:0] fifo_pop;
  logic [NumAnt-1:0] head_valid_q;
  axis_word_t [NumAnt-1:0] head_data_q;
  logic [NumAnt-1:0] lane_pop;
  logic [NumAnt-1:0][LaneCountWidth-1:0] lane_count;
  stamp_t [NumAnt-1:0] head_age_q;

  // Join
  logic [NumAnt-1:0] late_q;
  logic [NumAnt-1:0] late_now;
  logic [NumAnt-1:0] joined;
  logic [NumAnt-1:0] present;
  logic [NumAnt-1:0] due;
  logic [NumAnt-1:0] stale;
  logic [NumAnt-1:0] in_window;
  logic [NumAnt-1:0] rejoin;
  logic [NumAnt-1:0] newly_late;
  logic [NumAnt-1:0] entering_late;
  logic [NumAnt-1:0] start_subst;
  logic [NumAnt-1:0] remain_q;
  logic [NumAnt-1:0] subst_q;
  logic [NumAnt-1:0] vector_set;
  logic [NumAnt-1:0] vector_subst;
  logic [NumAnt-1:0] emit_onehot;
  logic [NumAnt-1:0] protect_mask;
  logic [NumAnt-1:0] drain_mask;
  logic [AntWidth-1:0] emit_antenna;
  stamp_t first_age;
  logic between_vectors;
  logic start;
  logic emit;
  logic emit_last;
  logic emit_subst;
  logic [HmTimeWidth-1:0] time_q;

  // Join output stage
  logic join_valid_q;
  logic join_last_q;
  logic join_subst_q;
  logic [HmAntIdxWidth-1:0] join_antenna_q;
  logic [HmTimeWidth-1:0] join_time_q;
  axis_word_t join_data_q;

  // Stalls and drops
  logic [NumAnt-1:0][StallWidth-1:0] stall_count_q;
  logic [NumAnt-1:0] stalled_q;
  logic [NumAnt-1:0] stall_set;
  logic [NumAnt-1:0] clip_over;
  logic [NumAnt-1:0] clip_drop_q;
  logic [NumAnt-1:0] late_drop_q;
  logic [NumAnt-1:0] late_next;
  logic [NumAnt-1:0] clip_first;
  logic [NumAnt-1:0] whole_q;
  logic [HmTimeWidth-1:0] next_time;
  logic [NumAnt-1:0][HmTimeWidth-1:0] late_time_q;
  logic [NumAnt-1:0][HmTimeWidth-1:0] clip_time_q;

  // Power meter to AGC
  logic window_end;
  logic [NumAnt-1:0] window_clean;

  // Configuration fields in use
  assign cfg_active  = cfg_slots_i[active_slot_i];
  assign active_mask = cfg_active.ant_mask[NumAnt-1:0];

  // Register the antenna mask of the join
  // The slot select arrives late from hm_ctrl, and through the slot multiplexer the join's start
  // and pop decisions missed the clock, so the join and the AGC use the mask one clock old.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q        <= '0;
      mask_before_q <= '0;
    end else begin
      mask_q        <= active_mask;
      mask_before_q <= mask_q;
    end
  end

  // Number the clocks for the lane stamps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  // Skid buffer, FIFO and head register per antenna, each sample stamped with its acceptance clock
  for (genvar a = 0; a < NumAnt; a++) begin : g_lane
    lane_word_t in_word;

    assign in_word = '{stamp: tick_q, data: s_tdata_i[a]};

    // The stamp moves while a sample waits at the port, so the AXI4-Stream checks of the skid
    // buffer are left to the port checks below
    hm_skid #(
        .T         (lane_word_t),
        .CheckInput(1'b0)
    ) u_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (s_tvalid_i[a]),
        .in_ready_o (skid_ready[a]),
        .in_data_i  (in_word),
        .out_valid_o(skid_valid[a]),
        .out_ready_i(fifo_ready[a]),
        .out_data_o (skid_data[a])
    );

    hm_fifo #(
        .T    (lane_word_t),
        .Depth(LaneDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (skid_valid[a]),
        .in_ready_o (fifo_ready[a]),
        .in_data_i  (skid_data[a]),
        .out_valid_o(fifo_valid[a]),
        .out_ready_i(fifo_pop[a]),
        .out_data_o (fifo_data[a]),
        .count_o    (lane_count[a])
    );

    // Register the head of the lane
    // The join reads a registered head and keeps its age in a counter, so the FIFO read pointer
    // stays off the path through the late decision, which missed 96 MHz after routing.
    assign fifo_pop[a] = fifo_valid[a] && (!head_valid_q[a] || lane_pop[a]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[a] <= 1'b0;
        head_age_q[a]   <= '0;
      end else begin
        head_valid_q[a] <= fifo_pop[a] || (head_valid_q[a] && !lane_pop[a]);
        head_age_q[a]   <= (fifo_pop[a] ? tick_q - fifo_data[a].stamp : head_age_q[a]) + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fifo_pop[a]) begin
        head_data_q[a] <= fifo_data[a].data;
      end
    end
  end

  // Close the inputs in reset
  // Gate ready with the reset itself because the skid flops clear only at the first clock edge
  // when the reset is low from power-up, and the port must be closed from the first instant.
  assign s_tready_o = skid_ready & {NumAnt{rst_ni}};

  // Classify the heads
  // An antenna that enters the mask while another stays joined counts as late from its first clock
  assign entering_late = ((mask_q & mask_before_q & ~late_q) != '0) ? (mask_q & ~mask_before_q) : '0;
  assign late_now = (late_q & mask_q) | entering_late;
  assign joined = mask_q & ~late_now;
  assign present = joined & head_valid_q;
  assign between_vectors = (remain_q == '0);

  always_comb begin
    for (int unsigned a = 0; a < NumAnt; a++) begin
      due[a]   = present[a] && (head_age_q[a] >= DueAge);
      stale[a] = head_age_q[a] >= StaleAge;
    end
  end

  // Find the earliest head of the joined antennas
  always_comb begin
    first_age = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      if (present[a] && head_age_q[a] > first_age) begin
        first_age = head_age_q[a];
      end
    end
  end

  // Pair a late head accepted within one clock of that earliest head
  always_comb begin
    for (int unsigned a = 0; a < NumAnt; a++) begin
      in_window[a] = (AgeWidth'(head_age_q[a]) + 1'b1 >= AgeWidth'(first_age)) &&
          (AgeWidth'(head_age_q[a]) <= AgeWidth'(first_age) + 1'b1);
    end
  end

  // Start a vector on its earliest due head, never later
  assign start = between_vectors && (due != '0);
  assign rejoin = (start && !burst_active_i) ? (late_now & head_valid_q & in_window) : '0;
  assign newly_late = start ? (joined & ~head_valid_q) : '0;
  assign start_subst = mask_q & ~(present | rejoin);

  // Emit one sample per clock in ascending antenna order
  assign emit = !between_vectors || start;
  assign vector_set = between_vectors ? mask_q : remain_q;
  assign vector_subst = between_vectors ? start_subst : subst_q;
  assign emit_onehot = vector_set & (~vector_set + 1'b1);
  assign emit_last = ((vector_set & ~emit_onehot) == '0);
  assign emit_subst = |(emit_onehot & vector_subst);

  always_comb begin
    emit_antenna = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      if (emit_onehot[a]) begin
        emit_antenna = AntWidth'(a);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q <= '0;
      subst_q  <= '0;
      time_q   <= '0;
    end else if (emit) begin
      remain_q <= vector_set & ~emit_onehot;
      subst_q  <= vector_subst;
      if (emit_last) begin
        time_q <= time_q + 1'b1;
      end
    end
  end

  // Pop for the join, drain idle lanes, late lanes in a burst and stale late heads
  assign protect_mask = between_vectors ? rejoin : (remain_q & ~subst_q);
  assign drain_mask = (~mask_q | (late_now & (burst_active_i ? '1 : stale))) & ~protect_mask;
  assign lane_pop = head_valid_q & (drain_mask | ((emit && !emit_subst) ? emit_onehot : '0));

  // Register the joined sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q <= 1'b0;
    end else begin
      join_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      join_last_q    <= emit_last;
      join_subst_q   <= emit_subst;
      join_antenna_q <= HmAntIdxWidth'(emit_antenna);
      join_time_q    <= time_q;
      join_data_q    <= emit_subst ? '0 : head_data_q[emit_antenna];
    end
  end

  // Mark late antennas
  assign late_next = (late_now & ~rejoin) | newly_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      late_q <= late_next;
    end
  end

  // Stamp each late run with its first substituted vector
  // An antenna that turns late inside a vector is substituted from the next vector on.
  assign next_time = between_vectors ? time_q : time_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_time_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        if (late_next[a] && !late_q[a]) begin
          late_time_q[a] <= next_time;
        end
      end
    end
  end

  // Count clocks that a late antenna stays without a sample
  for (genvar a = 0; a < NumAnt; a++) begin : g_stall
    assign stall_set[a] = late_now[a] && !head_valid_q[a] &&
        (stall_timeout_i != '0) && (stall_count_q[a] >= stall_timeout_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_count_q[a] <= '0;
      end else if (!late_now[a] || head_valid_q[a]) begin
        stall_count_q[a] <= '0;
      end else if (stall_count_q[a] != StallMax) begin
        stall_count_q[a] <= stall_count_q[a] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= '0;
    end else begin
      stalled_q <= ((stalled_q & ~rejoin) | stall_set) & mask_q;
    end
  end

  // Drop late antennas at once and clipping ones per burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_drop_q <= '0;
      clip_drop_q <= '0;
    end else if (!burst_active_i) begin
      late_drop_q <= '0;
      clip_drop_q <= '0;
    end else begin
      late_drop_q <= late_q & mask_q;
      clip_drop_q <= (burst_start_i ? '0 : clip_drop_q) | clip_over;
    end
  end

  // Stamp the first clip drop of a period with the vector of its crossing sample
  assign clip_first = burst_active_i ? (clip_over & ~(burst_start_i ? '0 : clip_drop_q)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_time_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        if (clip_first[a]) begin
          clip_time_q[a] <= join_time_q;
        end
      end
    end
  end

  // Drop the antennas late at a burst start from that whole burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= '0;
    end else if (!burst_active_i) begin
      whole_q <= '0;
    end else if (burst_start_i) begin
      whole_q <= late_q & mask_q;
    end
  end

  // DC removal, clip detection and power meter
  hm_ingress_cond #(
      .Build     (Build),
      .sample_t  (sample_t),
      .ClipWidth (ClipWidth),
      .PowerWidth(PowerWidth)
  ) u_cond (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_active_i  (cfg_active),
      .active_mask_i (active_mask),
      .burst_active_i(burst_active_i),
      .burst_start_i (burst_start_i),
      .clip_limit_i  (clip_limit_i),
      .valid_i       (join_valid_q),
      .last_i        (join_last_q),
      .subst_i       (join_subst_q),
      .antenna_i     (join_antenna_q),
      .time_i        (join_time_q),
      .data_i        (join_data_q),
      .smp_valid_o   (smp_valid_o),
      .smp_o         (smp_o),
      .clip_event_o  (clip_event_o),
      .clip_over_o   (clip_over),
      .window_end_o  (window_end),
      .window_clean_o(window_clean),
      .power_o       (power_o)
  );

  // Gain code
  hm_ingress_agc #(
      .NumAnt    (NumAnt),
      .PowerWidth(PowerWidth),
      .StepWidth (StepWidth)
  ) u_agc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (agc_enable_i),
      .burst_active_i(burst_active_i),
      .target_i      (agc_target_i),
      .step_i        (agc_step_i),
      .window_end_i  (window_end),
      .mask_i        (mask_q & window_clean),
      .power_i       (power_o),
      .gain_o        (agc_gain_o)
  );

  assign ant_late_o    = late_q;
  assign ant_stalled_o = stalled_q;
  assign ant_dropped_o = late_drop_q | clip_drop_q;
  assign drop_whole_o  = whole_q;

  // A clip drop that comes first keeps its vector when the antenna later turns late
  for (genvar a = 0; a < NumAnt; a++) begin : g_drop_time
    assign drop_time_o[a] = clip_drop_q[a] ? clip_time_q[a] : late_time_q[a];
  end

  // Only the mask of the active slot is used here, and the FIFO levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{cfg_active, lane_count};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Parameter checks
  initial begin
    assert (NumAnt >= 1 && NumAnt <= HmMaxAntennas)
    else $fatal(1, "hm_ingress: antenna count out of range");
  end

  // Closed while in reset
  // Wait for the third edge in reset, because a reset net that powers up
  // low has no falling edge in simulation and its flops clear only at a
  // clock edge
  a_tready_in_reset :
  assert property (@(posedge clk_i) !rst_ni [* 3] |-> s_tready_o == '0);
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni [* 3] |-> !smp_valid_o);

  // AXI4-Stream rules on every input
  for (genvar a = 0; a < NumAnt; a++) begin : g_axis_check
    a_tvalid_held :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        s_tvalid_i[a] && !s_tready_o[a] |=> s_tvalid_i[a]);
    a_tdata_stable :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        s_tvalid_i[a] && !s_tready_o[a] |=> $stable(
        s_tdata_i[a]
    ));

    // Stamps of joined heads never wrap, because a joined lane is popped once per vector
    a_joined_age :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        joined[a] && head_valid_q[a] |-> head_age_q[a] < StampWidth'(200));
  end

  // Lane heads refill without a gap, hold until popped and keep the age of their stamp
  stamp_t [NumAnt-1:0] head_stamp_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAnt; a++) begin
      if (fifo_pop[a]) begin
        head_stamp_q[a] <= fifo_data[a].stamp;
      end
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_head_check
    a_head_refill :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        fifo_valid[a] |=> head_valid_q[a]);
    a_head_held :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        head_valid_q[a] && !lane_pop[a] |=> head_valid_q[a] && $stable(
        head_data_q[a]
    ));
    a_head_age :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        head_valid_q[a] |-> head_age_q[a] == tick_q - head_stamp_q[a]);
  end

  // Joined lanes pop exactly once per vector they take part in
  logic [NumAnt-1:0][31:0] used_q;
  logic [NumAnt-1:0][31:0] offset_q;
  logic [31:0] vectors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q    <= '0;
      offset_q  <= '0;
      vectors_q <= '0;
    end else begin
      if (start) begin
        vectors_q <= vectors_q + 1;
      end
      for (int unsigned a = 0; a < NumAnt; a++) begin
        if (lane_pop[a] && !drain_mask[a]) begin
          used_q[a] <= used_q[a] + 1;
        end
        if (!joined[a] && !(start && rejoin[a])) begin
          offset_q[a] <= vectors_q - used_q[a] + (start ? 1 : 0);
        end
      end
    end
  end

  for (genvar a = 0; a < NumAnt; a++) begin : g_align_check
    a_heads_aligned :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        start && present[a] |-> vectors_q == used_q[a] + offset_q[a]);
  end

  // The join pops only lanes that hold a sample
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) (lane_pop & ~head_valid_q) == '0);
  a_emit_has_data :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      emit && !emit_subst |-> |(emit_onehot & head_valid_q));
  a_onehot :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) emit |-> $onehot(
      emit_onehot
  ));

  // Realignment only between bursts, and one joined antenna always stays
  a_rejoin_idle :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) burst_active_i |-> rejoin == '0);
  a_one_joined :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) $stable(
      mask_q
  ) && mask_q != '0 && $past(
      joined != '0
  ) |-> joined != '0);

  // Drops only during a burst, late and stalled flags only on active antennas
  a_drop_in_burst :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !burst_active_i |=> ant_dropped_o == '0);
  a_late_active :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) 1'b1 |=> (late_q & ~$past(
      mask_q
  )) == '0);
  a_whole_dropped :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) (whole_q & ~ant_dropped_o) == '0);
  a_stalled_late :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) (stalled_q & ~late_q) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
