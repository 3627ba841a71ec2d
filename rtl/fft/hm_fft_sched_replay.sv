// Replay frame slot finder

module hm_fft_sched_replay
  import hm_pkg::*;
#(
    parameter type req_t = hm_frame_req_t,
    parameter int unsigned NumBanks = 2,
    parameter int unsigned LaneWidth = 3,
    parameter int unsigned FlightWidth = 3,
    parameter int unsigned ThresholdWidth = HmMaxFftLog2 + 3
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 offer_valid_i,
    // Only the size, antennas and frame identity of an offer are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                                                 offer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 restart_i,
    input  logic                                                 live_alive_i,
    input  logic                                                 live_valid_i,
    input  logic signed [   HmTimeWidth-1:0]                     live_diff_i,
    input  logic signed [ThresholdWidth-1:0]                     live_threshold_i,
    input  logic        [ HmPeriodWidth-1:0]                     live_period_i,
    input  logic        [HmFftLog2Width-1:0]                     live_log2_i,
    input  logic        [     LaneWidth-1:0]                     live_lanes_i,
    input  logic                                                 credit_ok_i,
    input  logic        [   FlightWidth-1:0]                     flight_i,
    input  logic                                                 geometry_valid_i,
    input  logic        [HmFftLog2Width-1:0]                     geometry_log2_i,
    input  logic        [     LaneWidth-1:0]                     geometry_lanes_i,
    input  logic                                                 ces1_ok_i,
    input  logic        [      NumBanks-1:0]                     bank_valid_i,
    input  logic        [      NumBanks-1:0]                     bank_ready_i,
    input  logic        [      NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst_i,
    input  logic        [      NumBanks-1:0]                     bank_replay_i,
    output logic                                                 ready_o
);

  // Slack in sample vectors, clamped to the positive range of the multiplier
  localparam int unsigned SlackWidth = 16;
  localparam int unsigned PeriodWidth = HmPeriodWidth + 1;
  localparam int unsigned ProductWidth = SlackWidth + PeriodWidth;
  localparam int unsigned NeedWidth = HmMaxFftLog2 + 5;
  localparam int unsigned DiffWidth = HmTimeWidth + 1;
  localparam logic signed [DiffWidth-1:0] SlackMax = DiffWidth'((1 << (SlackWidth - 1)) - 1);
  // A fit is decided on a time index read six clocks earlier, and the live
  // frame may be raised in the clock of the replay's last read. These four
  // clocks cover both, so a live frame that is started just in time is
  // never held back by a replay frame.
  localparam int unsigned ReplayGuard = 4;
  // A live frame of another geometry must also wait for the replay frame to
  // leave the transform, which takes at most N n + 44 clocks more.
  localparam int unsigned GeometryGuard = 64;
  localparam int unsigned SettleWidth = 3;
  localparam logic [SettleWidth-1:0] SettleClocks = SettleWidth'(7);

  logic [LaneWidth-1:0] offer_lanes;
  logic [NeedWidth-1:0] offer_beats;
  logic offer_geometry_ok;
  logic offer_bank_ok;
  logic live_same_geometry;
  logic signed [DiffWidth-1:0] slack;
  logic signed [SlackWidth-1:0] slack_q;
  logic slack_valid_q;
  logic [1:0] product_valid_q;
  logic signed [ProductWidth-1:0] product;
  logic [NeedWidth-1:0] need_q;
  logic offer_ok_q;
  logic fit_q;
  logic [SettleWidth-1:0] settle_q;

  function automatic logic [LaneWidth-1:0] count_ones(input logic [HmMaxAntennas-1:0] mask);
    logic [LaneWidth-1:0] count;
    count = '0;
    for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
      count = count + LaneWidth'(mask[a]);
    end
    return count;
  endfunction

  // Size the offered frame
  assign offer_lanes = count_ones(offer_i.ant_mask);
  assign offer_beats = (offer_lanes[0] ? (NeedWidth'(1) << offer_i.fft_log2) : '0) +
      (offer_lanes[1] ? (NeedWidth'(2) << offer_i.fft_log2) : '0) +
      (offer_lanes[2] ? (NeedWidth'(4) << offer_i.fft_log2) : '0);
  assign live_same_geometry = (live_log2_i == offer_i.fft_log2) && (live_lanes_i == offer_lanes);

  // Check the geometry rule and the channel estimate banks
  assign offer_geometry_ok = !geometry_valid_i || (flight_i == '0) ||
      (geometry_log2_i == offer_i.fft_log2 && geometry_lanes_i == offer_lanes);

  always_comb begin
    offer_bank_ok = 1'b1;
    if (offer_i.desc.kind == HmFrameCes1) begin
      offer_bank_ok = ces1_ok_i;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_valid_i[b] && bank_replay_i[b]) begin
          offer_bank_ok = 1'b0;
        end
      end
    end else if (offer_i.desc.kind == HmFrameData && offer_i.desc.symbol == '0) begin
      offer_bank_ok = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_valid_i[b] && bank_ready_i[b] && bank_replay_i[b] &&
            bank_burst_i[b] == offer_i.desc.burst_id) begin
          offer_bank_ok = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q     <= '0;
      offer_ok_q <= 1'b0;
    end else begin
      need_q <= (live_same_geometry ? offer_beats : (offer_beats << 1) + NeedWidth'(GeometryGuard)) +
          NeedWidth'(ReplayGuard);
      offer_ok_q <= offer_valid_i && offer_geometry_ok && offer_bank_ok;
    end
  end

  // Vectors left before the live frame is due, less one for the phase of the ring clock
  assign slack = DiffWidth'(live_threshold_i) - DiffWidth'(live_diff_i) - DiffWidth'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_q         <= '0;
      slack_valid_q   <= 1'b0;
      product_valid_q <= '0;
      fit_q           <= 1'b0;
    end else begin
      slack_q <= (slack < 0) ? '0 : (slack > SlackMax) ? SlackMax[SlackWidth-1:0] :
          slack[SlackWidth-1:0];
      slack_valid_q <= live_valid_i;
      product_valid_q <= {product_valid_q[0], slack_valid_q};
      fit_q <= product_valid_q[1] && (product >= $signed(ProductWidth'(need_q)));
    end
  end

  // Convert the slack to clocks
  hm_mult #(
      .AWidth(SlackWidth),
      .BWidth(PeriodWidth)
  ) u_slack_clocks (
      .clk_i(clk_i),
      .a_i  (slack_q),
      .b_i  ($signed({1'b0, live_period_i})),
      .p_o  (product)
  );

  // Wait for the pipeline after every change of the live or replay state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleClocks;
    end else if (restart_i || !offer_valid_i) begin
      settle_q <= SettleClocks;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign ready_o = offer_valid_i && offer_ok_q && (settle_q == '0) && credit_ok_i &&
      (!live_alive_i || fit_q);

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Offer is a replay frame
  a_offer_replay :
  assert property (@(posedge clk_i) disable iff (checks_off)
      offer_valid_i |-> offer_i.replay && offer_i.desc.replay);

  // A fit is only claimed with live slack in hand
  a_fit_slack :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ready_o && live_alive_i |-> product > 0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
