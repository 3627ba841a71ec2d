// Antenna ingress
module hm_ingress
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build      = HmBuildLarge,
    parameter  type         sample_t   = hm_sample_t,
    localparam int unsigned NumAnt     = Build.num_antennas,
    localparam int unsigned AxisWidth  = 2 * HmAdcWidth,
    localparam int unsigned StallWidth = 16,
    localparam int unsigned ClipWidth  = 12,
    localparam int unsigned PowerWidth = 16,
    localparam int unsigned StepWidth  = 4
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  hm_cfg_slots_t                                   cfg_slots_i,
    input  logic          [HmSlotWidth-1:0]                 active_slot_i,
    input  logic          [     NumAnt-1:0]                 s_tvalid_i,
    output logic          [     NumAnt-1:0]                 s_tready_o,
    input  logic          [     NumAnt-1:0][ AxisWidth-1:0] s_tdata_i,
    input  logic                                            burst_active_i,
    input  logic          [ StallWidth-1:0]                 stall_timeout_i,
    input  logic          [  ClipWidth-1:0]                 clip_limit_i,
    input  logic                                            agc_enable_i,
    input  logic          [ PowerWidth-1:0]                 agc_target_i,
    input  logic          [  StepWidth-1:0]                 agc_step_i,
    output logic                                            smp_valid_o,
    output sample_t                                         smp_o,
    output logic          [ HmAgcWidth-1:0]                 agc_gain_o,
    output logic          [     NumAnt-1:0]                 ant_stalled_o,
    output logic          [     NumAnt-1:0]                 ant_dropped_o,
    output logic          [     NumAnt-1:0]                 clip_event_o,
    output logic          [     NumAnt-1:0][PowerWidth-1:0] power_o
);
  // Size each lane to ride out a stall timeout of 64 sample periods on the healthy antennas,
  // plus eight samples for the pipeline between the skid buffer and the join.
  localparam int unsigned StallCover = 64;
  localparam int unsigned FifoDepth = StallCover + 8;
  localparam int unsigned FifoCountWidth = hm_clog2(FifoDepth + 1);
  localparam int unsigned FlushClocks = 2 * FifoDepth;
  localparam int unsigned FlushWidth = hm_clog2(FlushClocks + 1);
  localparam int unsigned AntWidth = hm_clog2(NumAnt);
  localparam logic [StallWidth-1:0] StallMax = '1;

  typedef logic [AxisWidth-1:0] axis_word_t;

  // Active configuration
  hm_cfg_t cfg_active;
  logic [NumAnt-1:0] active_mask;

  // Lanes
  logic [NumAnt-1:0] skid_ready;
  logic [NumAnt-1:0] skid_valid;
  axis_word_t [NumAnt-1:0] skid_data;
  logic [NumAnt-1:0] fifo_ready;
  logic [NumAnt-1:0] lane_valid;
  axis_word_t [NumAnt-1:0] lane_data;
  logic [NumAnt-1:0] lane_pop;
  logic [NumAnt-1:0][FifoCountWidth-1:0] lane_count;

  // Join
  logic [NumAnt-1:0] remain_q;
  logic [NumAnt-1:0] subst_q;
  logic [NumAnt-1:0] include_mask;
  logic [NumAnt-1:0] vector_set;
  logic [NumAnt-1:0] vector_subst;
  logic [NumAnt-1:0] emit_onehot;
  logic [AntWidth-1:0] emit_antenna;
  logic [NumAnt-1:0] protect_mask;
  logic [NumAnt-1:0] drain_mask;
  logic between_vectors;
  logic start_ok;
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

  // Stalls, flush and drops
  logic [NumAnt-1:0][StallWidth-1:0] stall_count_q;
  logic [NumAnt-1:0] stalled_q;
  logic [NumAnt-1:0] stall_set;
  logic [NumAnt-1:0] revive_q;
  logic [NumAnt-1:0] rejoin_mask;
  logic rejoin;
  logic purge;
  logic [FlushWidth-1:0] flush_count_q;
  logic flushing;
  logic [NumAnt-1:0] dropped_q;
  logic [NumAnt-1:0] clip_over;

  // Power meter to AGC
  logic window_end;
  logic [NumAnt-1:0] agc_mask_q;

  // Configuration fields in use
  assign cfg_active  = cfg_slots_i[active_slot_i];
  assign active_mask = cfg_active.ant_mask[NumAnt-1:0];

  // Skid buffer and FIFO per antenna
  for (genvar a = 0; a < NumAnt; a++) begin : g_lane
    hm_skid #(
        .T(axis_word_t)
    ) u_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (s_tvalid_i[a]),
        .in_ready_o (skid_ready[a]),
        .in_data_i  (s_tdata_i[a]),
        .out_valid_o(skid_valid[a]),
        .out_ready_i(fifo_ready[a]),
        .out_data_o (skid_data[a])
    );

    hm_fifo #(
        .T    (axis_word_t),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (skid_valid[a]),
        .in_ready_o (fifo_ready[a]),
        .in_data_i  (skid_data[a]),
        .out_valid_o(lane_valid[a]),
        .out_ready_i(lane_pop[a]),
        .out_data_o (lane_data[a]),
        .count_o    (lane_count[a])
    );
  end

  // Close the inputs in reset
  // Gate ready with the reset itself because the skid flops clear only at the first clock edge
  // when the reset is low from power-up, and the port must be closed from the first instant.
  assign s_tready_o = skid_ready & {NumAnt{rst_ni}};

  // Pick the vector's antennas
  assign between_vectors = (remain_q == '0);
  assign include_mask = active_mask & ~stalled_q;
  assign start_ok = between_vectors && !flushing && !rejoin && (active_mask != '0) &&
      ((include_mask & ~lane_valid) == '0);
  assign emit = !between_vectors || start_ok;
  assign vector_set = between_vectors ? active_mask : remain_q;
  assign vector_subst = between_vectors ? (active_mask & stalled_q) : subst_q;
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

  // Pop for the join, drain idle and stalled lanes, and every lane while purging
  assign purge = rejoin || flushing;
  assign protect_mask = purge ? '0 : (between_vectors ? include_mask : (remain_q & ~subst_q));
  assign drain_mask = (~active_mask | stalled_q | {NumAnt{purge}}) & ~protect_mask;
  assign lane_pop = lane_valid & (drain_mask | ((emit && !emit_subst) ? emit_onehot : '0));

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
      join_data_q    <= emit_subst ? '0 : lane_data[emit_antenna];
    end
  end

  // Count clocks without a sample while others wait
  for (genvar a = 0; a < NumAnt; a++) begin : g_stall
    logic others_waiting;
    logic watched;

    assign others_waiting = |(lane_valid & include_mask & ~(NumAnt'(1) << a));
    assign watched = active_mask[a] && !stalled_q[a] && !flushing;
    assign stall_set[a] = watched && !lane_valid[a] && (stall_timeout_i != '0) &&
        (stall_count_q[a] >= stall_timeout_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_count_q[a] <= '0;
      end else if (!watched || lane_valid[a]) begin
        stall_count_q[a] <= '0;
      end else if (others_waiting && stall_count_q[a] != StallMax) begin
        stall_count_q[a] <= stall_count_q[a] + 1'b1;
      end
    end
  end

  // Remember idle samples of stalled antennas
  // A stalled lane is drained in the clock its sample shows, which is rarely a clock between
  // vectors when the streams are paced, so the sample is kept as a flag until the join can act.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revive_q <= '0;
    end else if (burst_active_i || rejoin) begin
      revive_q <= '0;
    end else begin
      revive_q <= (revive_q | lane_valid) & stalled_q & active_mask;
    end
  end

  // Rejoin when idle, then flush every lane together
  assign rejoin_mask = stalled_q & active_mask & (lane_valid | revive_q);
  assign rejoin = !burst_active_i && (rejoin_mask != '0) && between_vectors && !flushing;
  assign flushing = (flush_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q     <= '0;
      flush_count_q <= '0;
    end else begin
      stalled_q <= (stalled_q & active_mask & ~(rejoin ? rejoin_mask : '0)) | stall_set;
      if (rejoin) begin
        flush_count_q <= FlushWidth'(FlushClocks);
      end else if (flushing) begin
        flush_count_q <= flush_count_q - 1'b1;
      end
    end
  end

  // Drop stalled or clipping antennas until the burst ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else if (!burst_active_i) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_q | (stalled_q & active_mask) | clip_over;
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
      .power_o       (power_o)
  );

  // Register the AGC's antenna set
  // The slot select arrives late from hm_ctrl, and through the slot multiplexer it left no time
  // for the peak search and the gain step in the same clock, so the loop sees the set one clock old.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_mask_q <= '0;
    end else begin
      agc_mask_q <= include_mask;
    end
  end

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
      .mask_i        (agc_mask_q),
      .power_i       (power_o),
      .gain_o        (agc_gain_o)
  );

  assign ant_stalled_o = stalled_q;
  assign ant_dropped_o = dropped_q;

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
  end

  // The join pops only lanes that hold a sample
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) (lane_pop & ~lane_valid) == '0);
  a_emit_has_data :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      emit && !emit_subst |-> |(emit_onehot & lane_valid));
  a_onehot :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) emit |-> $onehot(
      emit_onehot
  ));

  // Vectors are whole and the flush emits nothing
  a_no_emit_in_flush :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) flushing |-> between_vectors && !emit);

  // Rejoin evidence only from idle samples
  a_revive_idle :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) burst_active_i |=> revive_q == '0);

  // Drops only during a burst, stalls only on active antennas
  a_drop_in_burst :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !burst_active_i |=> dropped_q == '0);
  a_stall_active :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) 1'b1 |=> (stalled_q & ~$past(
      active_mask
  )) == '0);
  a_flush_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      flush_count_q <= FlushWidth'(FlushClocks));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
