// Radix-2^2 SDF transform

module hm_fft_core
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type rot_t = hm_rot_beat_t,
    parameter type desc_t = hm_desc_t,
    parameter type bin_t = hm_bin_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  hm_cfg_slots_t                     cfg_slots_i,
    input  logic                              rot_valid_i,
    input  rot_t                              rot_i,
    input  logic                              desc_valid_i,
    input  desc_t                             desc_i,
    input  logic          [HmMaxAntennas-1:0] use_i,
    output logic                              bin_valid_o,
    output bin_t                              bin_o,
    output logic                              desc_valid_o,
    output desc_t                             desc_o,
    output logic                              idle_o,
    output logic                              frame_done_o,
    output logic                              frame_drop_o,
    output logic                              frame_cancel_o,
    output logic                              start_o,
    output desc_t                             start_desc_o,
    input  logic                              cancel_i,
    output logic                              push_o,
    output logic                              final_valid_o,
    output desc_t                             final_o
);

  localparam int unsigned MaxLog2 = Build.fft_max_log2;
  localparam int unsigned MaxLanes = Build.num_antennas;
  localparam int unsigned LaneWidth = hm_clog2(MaxLanes + 1);
  localparam int unsigned BeatsWidth = MaxLog2 + LaneWidth;
  localparam int unsigned FirstWidth = 15;
  localparam int unsigned WideWidth = FirstWidth + MaxLog2;
  localparam int unsigned RoundWidth = WideWidth + 1;
  localparam int unsigned MagnitudeWidth = HmRotWidth;
  localparam int unsigned BitLengthWidth = hm_clog2(MagnitudeWidth + 1);
  localparam int unsigned ExponentBase = 16;
  localparam int unsigned FramesWidth = 3;
  localparam int unsigned DescDepth = 2;
  localparam logic signed [HmBinDataWidth-1:0] BinMax = {1'b0, {(HmBinDataWidth - 1) {1'b1}}};
  localparam logic signed [HmBinDataWidth-1:0] BinMin = {1'b1, {(HmBinDataWidth - 1) {1'b0}}};

  typedef logic [HmMaxAntennas-1:0][HmExpWidth-1:0] exponents_t;

  // Geometry of the frames in the pipeline
  logic [HmFftLog2Width-1:0] log2_q;
  logic [LaneWidth-1:0] lanes_q;
  logic [BeatsWidth-1:0] beats_q;
  logic [LaneWidth-1:0] new_lanes;
  logic [HmFftLog2Width-1:0] new_log2;

  // Input register
  logic in_valid_q;
  logic in_first_q;
  logic in_last_q;
  logic [HmAntIdxWidth-1:0] in_antenna_q;
  logic signed [HmRotWidth-1:0] in_re_q;
  logic signed [HmRotWidth-1:0] in_im_q;
  desc_t desc_q;
  logic in_drop_q;
  logic [BeatsWidth-1:0] in_left_q;
  logic in_drop;

  // Block exponent
  logic [MagnitudeWidth-1:0] magnitude;
  logic [MagnitudeWidth-1:0] peak_q[HmMaxAntennas];
  logic [MagnitudeWidth-1:0] peak_next[HmMaxAntennas];
  exponents_t exponents;
  desc_t desc_push;
  logic push_ready;
  logic head_valid;
  desc_t head;
  logic head_pop;
  logic [hm_clog2(DescDepth + 1)-1:0] desc_count;

  // Stage chain
  logic stage_valid[MaxLog2+1];
  logic stage_first[MaxLog2+1];
  logic stage_drop[MaxLog2+1];
  logic stage_drop_here[MaxLog2+1];
  logic signed [WideWidth-1:0] stage_re[MaxLog2+1];
  logic signed [WideWidth-1:0] stage_im[MaxLog2+1];

  // Output
  logic [LaneWidth-1:0] out_lane;
  logic [MaxLog2-1:0] out_vector;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic out_cancel;
  logic cancel_q;
  logic cancel_start_q;
  logic [HmAntIdxWidth-1:0] out_antenna;
  logic [HmExpWidth-1:0] out_shift;
  logic [RoundWidth-1:0] out_half;
  logic [MaxLog2-1:0] reversed;
  logic round_valid_q;
  logic round_first_q;
  logic round_last_q;
  logic round_cancel_q;
  logic [HmBinWidth-1:0] round_bin_q;
  logic [HmAntIdxWidth-1:0] round_antenna_q;
  logic [HmExpWidth-1:0] round_shift_q;
  logic signed [RoundWidth-1:0] round_re_q;
  logic signed [RoundWidth-1:0] round_im_q;
  desc_t desc_hold_q;
  logic bin_valid_q;
  logic desc_valid_q;
  logic bin_end_q;
  bin_t bin_q;
  logic [FramesWidth-1:0] frames_q;

  function automatic logic [LaneWidth-1:0] count_ones(input logic [HmMaxAntennas-1:0] mask);
    logic [LaneWidth-1:0] count;
    count = '0;
    for (int unsigned a = 0; a < MaxLanes; a++) begin
      count = count + LaneWidth'(mask[a]);
    end
    return count;
  endfunction

  function automatic logic [HmAntIdxWidth-1:0] lane_antenna(input logic [HmMaxAntennas-1:0] mask,
                                                            input logic [LaneWidth-1:0] lane);
    logic [HmAntIdxWidth-1:0] antenna;
    logic [LaneWidth-1:0] seen;
    antenna = '0;
    seen = '0;
    for (int unsigned a = 0; a < MaxLanes; a++) begin
      if (mask[a]) begin
        if (seen == lane) begin
          antenna = HmAntIdxWidth'(a);
        end
        seen = seen + 1'b1;
      end
    end
    return antenna;
  endfunction

  function automatic logic [BitLengthWidth-1:0] bit_length(input logic [MagnitudeWidth-1:0] value);
    logic [BitLengthWidth-1:0] length;
    length = '0;
    for (int unsigned b = 0; b < MagnitudeWidth; b++) begin
      if (value[b]) begin
        length = BitLengthWidth'(b + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [MagnitudeWidth-1:0] absolute(input logic signed [HmRotWidth-1:0] value);
    return value[HmRotWidth-1] ? MagnitudeWidth'(-value) : MagnitudeWidth'(value);
  endfunction

  // Latch the geometry with each frame
  assign new_log2  = cfg_slots_i[desc_i.slot].fft_log2;
  assign new_lanes = count_ones(desc_i.ant_frame);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log2_q  <= HmFftLog2Width'(HmMinFftLog2);
      lanes_q <= LaneWidth'(1);
      beats_q <= BeatsWidth'(1) << HmMinFftLog2;
    end else if (desc_valid_i) begin
      log2_q  <= new_log2;
      lanes_q <= new_lanes;
      beats_q <= BeatsWidth'(new_lanes) << new_log2;
    end
  end

  // Count the beats a frame still owes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_left_q <= '0;
    end else if (rot_valid_i && rot_i.first) begin
      in_left_q <= (BeatsWidth'(new_lanes) << new_log2) - 1'b1;
    end else if (rot_valid_i) begin
      in_left_q <= in_left_q - 1'b1;
    end else begin
      in_left_q <= '0;
    end
  end

  // A frame whose beats stop short was cut at the input ring
  assign in_drop = !rot_valid_i && (in_left_q != '0);

  // Register the input beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_drop_q  <= 1'b0;
    end else begin
      in_valid_q <= rot_valid_i;
      in_first_q <= rot_valid_i && rot_i.first;
      in_last_q  <= rot_valid_i && rot_i.last;
      in_drop_q  <= in_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    in_antenna_q <= rot_i.antenna;
    in_re_q      <= rot_valid_i ? rot_i.re : '0;
    in_im_q      <= rot_valid_i ? rot_i.im : '0;
    if (desc_valid_i) begin
      desc_q <= desc_i;
    end
  end

  // Track the peak of every antenna
  assign magnitude = (absolute(
      in_re_q
  ) > absolute(
      in_im_q
  )) ? absolute(
      in_re_q
  ) : absolute(
      in_im_q
  );

  always_comb begin
    for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
      peak_next[a] = (in_valid_q && in_first_q) ? '0 : peak_q[a];
      if (in_valid_q && (32'(in_antenna_q) == a) && (in_first_q || magnitude > peak_q[a])) begin
        peak_next[a] = magnitude;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
        peak_q[a] <= '0;
      end
    end else begin
      peak_q <= peak_next;
    end
  end

  // Derive the exponents at the last beat
  always_comb begin
    logic [HmExpWidth+1:0] sum;
    for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
      sum = (HmExpWidth + 2)'(log2_q) + (HmExpWidth + 2)'(bit_length(peak_next[a]));
      exponents[a] = '0;
      if (desc_q.ant_frame[a] && (sum > (HmExpWidth + 2)'(ExponentBase))) begin
        exponents[a] = HmExpWidth'(sum - (HmExpWidth + 2)'(ExponentBase));
      end
    end
    desc_push = desc_q;
    desc_push.exponent = exponents;
    desc_push.ant_use = use_i;
  end

  // Report the frame's final descriptor
  assign push_o = in_valid_q && in_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_o <= 1'b0;
      final_o       <= '0;
    end else begin
      final_valid_o <= push_o;
      if (push_o) begin
        final_o <= desc_push;
      end
    end
  end

  hm_fifo #(
      .T    (desc_t),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_o),
      .in_ready_o (push_ready),
      .in_data_i  (desc_push),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (desc_count)
  );

  // Feed the frame into its first stage
  assign stage_valid[0] = 1'b0;
  assign stage_first[0] = 1'b0;
  assign stage_drop[0] = 1'b0;
  assign stage_drop_here[0] = 1'b0;
  assign stage_re[0] = '0;
  assign stage_im[0] = '0;

  for (genvar s = 0; s < MaxLog2; s++) begin : g_stage
    localparam int unsigned InWidth = FirstWidth + s;
    logic entry;
    logic valid;
    logic first;
    logic drop;
    logic drop_here;
    logic signed [InWidth-1:0] re;
    logic signed [InWidth-1:0] im;
    logic signed [InWidth:0] out_re;
    logic signed [InWidth:0] out_im;

    assign entry = (32'(log2_q) + s) == MaxLog2;
    assign valid = entry ? in_valid_q : stage_valid[s];
    assign first = entry ? in_first_q : stage_first[s];
    assign drop = entry ? in_drop_q : stage_drop[s];
    assign drop_here = entry ? in_drop_q : stage_drop_here[s];
    assign re = entry ? InWidth'(in_re_q) : InWidth'(stage_re[s]);
    assign im = entry ? InWidth'(in_im_q) : InWidth'(stage_im[s]);

    hm_fft_stage #(
        .MaxLog2 (MaxLog2),
        .MaxLanes(MaxLanes),
        .Index   (s),
        .InWidth (InWidth)
    ) u_stage (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .log2_i         (log2_q),
        .lanes_i        (lanes_q),
        .beats_i        (beats_q),
        .in_valid_i     (valid),
        .in_first_i     (first),
        .in_drop_i      (drop),
        .in_drop_here_i (drop_here),
        .in_re_i        (re),
        .in_im_i        (im),
        .out_valid_o    (stage_valid[s+1]),
        .out_first_o    (stage_first[s+1]),
        .out_drop_o     (stage_drop[s+1]),
        .out_drop_here_o(stage_drop_here[s+1]),
        .out_re_o       (out_re),
        .out_im_o       (out_im)
    );

    assign stage_re[s+1] = WideWidth'(out_re);
    assign stage_im[s+1] = WideWidth'(out_im);
  end

  // Count output positions
  assign out_valid = stage_valid[MaxLog2];
  assign out_first = out_valid && stage_first[MaxLog2];
  assign out_last = out_valid && (out_lane + 1'b1 >= lanes_q) &&
      ((BeatsWidth'(out_vector) + 1'b1) == (BeatsWidth'(1) << log2_q));

  hm_fft_position #(
      .LaneWidth  (LaneWidth),
      .VectorWidth(MaxLog2)
  ) u_out_position (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .lanes_i (lanes_q),
      .valid_i (out_valid),
      .first_i (stage_first[MaxLog2]),
      .lane_o  (out_lane),
      .vector_o(out_vector)
  );

  // Look up the exponent and add the rounding half
  assign out_antenna = lane_antenna(head.ant_frame, out_lane);
  assign out_shift = head.exponent[out_antenna];
  assign out_half = (out_shift == '0) ? '0 : RoundWidth'(1) << (out_shift - 1'b1);
  assign head_pop = out_last;

  // Offer every frame's descriptor for a cancel as its output starts
  assign start_o = out_first;
  assign start_desc_o = head;

  // Hold the cancel of a frame across its output run
  assign out_cancel = out_first ? cancel_i : cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q       <= 1'b0;
      cancel_start_q <= 1'b0;
    end else begin
      if (out_first) begin
        cancel_q <= cancel_i;
      end
      cancel_start_q <= out_first && cancel_i;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < MaxLog2; b++) begin
      reversed[b] = out_vector[MaxLog2-1-b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q  <= 1'b0;
      round_first_q  <= 1'b0;
      round_last_q   <= 1'b0;
      round_cancel_q <= 1'b0;
    end else begin
      round_valid_q  <= out_valid;
      round_first_q  <= out_first;
      round_last_q   <= out_last;
      round_cancel_q <= out_valid && out_cancel;
    end
  end

  always_ff @(posedge clk_i) begin
    round_bin_q     <= HmBinWidth'(reversed >> (MaxLog2 - 32'(log2_q)));
    round_antenna_q <= out_antenna;
    round_shift_q   <= out_shift;
    round_re_q      <= RoundWidth'(stage_re[MaxLog2]) + $signed(out_half);
    round_im_q      <= RoundWidth'(stage_im[MaxLog2]) + $signed(out_half);
    if (out_first) begin
      desc_hold_q <= head;
    end
  end

  // Shift by the exponent and saturate
  function automatic logic signed [HmBinDataWidth-1:0] scale(
      input logic signed [RoundWidth-1:0] value, input logic [HmExpWidth-1:0] shift);
    logic signed [RoundWidth-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > RoundWidth'(BinMax)) begin
      return BinMax;
    end else if (shifted < RoundWidth'(BinMin)) begin
      return BinMin;
    end
    return HmBinDataWidth'(shifted);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q  <= 1'b0;
      desc_valid_q <= 1'b0;
      bin_end_q    <= 1'b0;
      bin_q        <= '0;
    end else begin
      // A cancelled frame leaves no bin, but its end still counts
      bin_valid_q   <= round_valid_q && !round_cancel_q;
      desc_valid_q  <= round_first_q && !round_cancel_q;
      bin_end_q     <= round_last_q;
      bin_q.first   <= round_first_q && !round_cancel_q;
      bin_q.last    <= round_last_q && !round_cancel_q;
      bin_q.bin     <= round_bin_q;
      bin_q.antenna <= round_antenna_q;
      bin_q.re      <= scale(round_re_q, round_shift_q);
      bin_q.im      <= scale(round_im_q, round_shift_q);
    end
  end

  assign bin_valid_o    = bin_valid_q;
  assign bin_o          = bin_q;
  assign desc_valid_o   = desc_valid_q;
  assign desc_o         = desc_hold_q;
  assign frame_done_o   = bin_end_q;
  assign frame_drop_o   = stage_drop[MaxLog2];
  assign frame_cancel_o = cancel_start_q;

  // Count frames inside the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
    end else begin
      frames_q <= frames_q + FramesWidth'(rot_valid_i && rot_i.first) - FramesWidth'(frame_done_o) -
          FramesWidth'(frame_drop_o);
    end
  end

  assign idle_o = (frames_q == '0);

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic [BeatsWidth-1:0] in_remaining_q;
  logic in_open_q;
  logic [LaneWidth-1:0] check_lane_q;
  logic [LaneWidth-1:0] check_lane;

  assign check_lane = in_first_q ? '0 : check_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_lane_q <= '0;
    end else if (in_valid_q) begin
      check_lane_q <= (check_lane + 1'b1 >= lanes_q) ? '0 : check_lane + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q      <= 1'b0;
      in_remaining_q <= '0;
    end else if (rot_valid_i && rot_i.first) begin
      in_open_q      <= !rot_i.last;
      in_remaining_q <= (BeatsWidth'(new_lanes) << new_log2) - 1'b1;
    end else if (rot_valid_i) begin
      in_open_q      <= !rot_i.last;
      in_remaining_q <= in_remaining_q - 1'b1;
    end else if (in_drop) begin
      in_open_q <= 1'b0;
    end
  end

  // Descriptor beside every first beat
  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      desc_valid_i == (rot_valid_i && rot_i.first));

  // The drop checks start after a reset has been seen, because the drop
  // markers power up random
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  // Beats of a frame on consecutive clocks
  a_input_contiguous :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_open_q && rot_valid_i |-> !rot_i.first);
  a_input_open :
  assert property (@(posedge clk_i) disable iff (checks_off || !reset_seen_q)
      in_open_q == (in_left_q != '0));

  // A dropped frame leaves the stage chain before any of its bins
  a_drop_hidden :
  assert property (@(posedge clk_i) disable iff (checks_off || !reset_seen_q)
      !stage_drop_here[MaxLog2]);
  a_drop_counted :
  assert property (@(posedge clk_i) disable iff (checks_off || !reset_seen_q)
      frame_drop_o |-> frames_q != '0);
  a_input_quiet :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      !in_open_q && rot_valid_i |-> rot_i.first);
  a_input_last :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_open_q && rot_valid_i |-> rot_i.last == (in_remaining_q == BeatsWidth'(1)));

  // Antennas in ascending order as the descriptor says
  a_input_antenna :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_valid_q |-> in_antenna_q == lane_antenna(
      desc_q.ant_frame, check_lane
  ));

  // Geometry changes only into an empty pipeline
  a_geometry_idle :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      desc_valid_i && (new_log2 != log2_q || new_lanes != lanes_q) |-> idle_o);
  a_geometry_legal :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      desc_valid_i |-> new_log2 >= HmFftLog2Width'(HmMinFftLog2) && 32'(new_log2) <= MaxLog2 &&
      new_lanes != '0);

  // Descriptor queue neither overflows nor runs dry
  a_desc_push :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) in_valid_q && in_last_q |-> push_ready);
  a_desc_count :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) 32'(desc_count) <= DescDepth);
  a_desc_ready :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) out_valid |-> head_valid);

  // Frame count in range, with one more for a dropped frame whose marker is
  // still in the stages
  a_frames_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) frames_q <= FramesWidth'(DescDepth + 2));

  // A frame is cancelled only as its output starts, and a cancelled frame shows no bin
  a_cancel_at_start :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) cancel_i |-> out_first);
  a_cancel_hidden :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      round_valid_q && round_cancel_q |=> !bin_valid_o && !desc_valid_o);

  // No saturation at the output
  a_no_saturation :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      round_valid_q |-> (round_re_q >>> round_shift_q) <= RoundWidth'(BinMax) &&
      (round_re_q >>> round_shift_q) >= RoundWidth'(BinMin) &&
      (round_im_q >>> round_shift_q) <= RoundWidth'(BinMax) &&
      (round_im_q >>> round_shift_q) >= RoundWidth'(BinMin));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
