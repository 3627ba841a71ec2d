// FFT delay-feedback stage

module hm_fft_stage #(
    parameter  int unsigned MaxLog2    = hm_pkg::HmMaxFftLog2,
    parameter  int unsigned MaxLanes   = hm_pkg::HmMaxAntennas,
    parameter  int unsigned Index      = 0,
    parameter  int unsigned InWidth    = 15,
    localparam int unsigned OutWidth   = InWidth + 1,
    localparam int unsigned LaneWidth  = hm_pkg::hm_clog2(MaxLanes + 1),
    localparam int unsigned Log2Width  = hm_pkg::HmFftLog2Width,
    localparam int unsigned BeatsWidth = MaxLog2 + LaneWidth
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [ Log2Width-1:0] log2_i,
    input  logic        [ LaneWidth-1:0] lanes_i,
    input  logic        [BeatsWidth-1:0] beats_i,
    input  logic                         in_valid_i,
    input  logic                         in_first_i,
    input  logic                         in_drop_i,
    input  logic                         in_drop_here_i,
    input  logic signed [   InWidth-1:0] in_re_i,
    input  logic signed [   InWidth-1:0] in_im_i,
    output logic                         out_valid_o,
    output logic                         out_first_o,
    output logic                         out_drop_o,
    output logic                         out_drop_here_o,
    output logic signed [  OutWidth-1:0] out_re_o,
    output logic signed [  OutWidth-1:0] out_im_o
);

  // Stage geometry
  localparam int unsigned SpanLog2 = MaxLog2 - 1 - Index;
  localparam int unsigned MaxLength = (1 << SpanLog2) * MaxLanes;
  localparam int unsigned LengthWidth = hm_pkg::hm_clog2(MaxLength + 1);
  localparam bit SecondOfPair = ((MaxLog2 - Index) % 2) == 1;
  localparam bit HasTwiddle = SecondOfPair && (Index != MaxLog2 - 1);
  localparam bit HasPairBit = (SpanLog2 + 1) < MaxLog2;
  localparam int unsigned LoneLog2 = MaxLog2 - Index;
  localparam int unsigned TableLog2 = hm_pkg::HmMaxFftLog2;
  localparam int unsigned TwiddleLatency = 6;
  localparam int unsigned TwiddleWidth = 16;
  localparam int unsigned TwiddleShift = 14;
  localparam int unsigned PairShift = (TableLog2 >= SpanLog2 + 2) ? TableLog2 - SpanLog2 - 2 : 0;

  typedef struct packed {
    logic signed [OutWidth-1:0] re;
    logic signed [OutWidth-1:0] im;
  } word_t;

  logic [LengthWidth-1:0] length;
  logic [LaneWidth-1:0] in_lane;
  logic [MaxLog2-1:0] in_vector;
  logic second_half;
  logic rotate;
  logic lone;
  word_t sample;
  word_t line_in;
  word_t line_out;
  word_t butterfly;
  word_t butterfly_q;
  logic [LengthWidth-1:0] countdown_q;
  logic pending_q;
  logic mid_start;
  logic mid_valid_q;
  logic mid_first_q;
  logic [LaneWidth-1:0] mid_lane_q;
  logic [MaxLog2-1:0] mid_vector_q;
  logic [BeatsWidth-1:0] remaining_q;
  logic drop_pending;
  logic drop_running;
  logic drop_q;
  logic drop_here_q;

  assign length = LengthWidth'(lanes_i) << SpanLog2;
  assign lone   = SecondOfPair && (32'(log2_i) == LoneLog2);

  // Position of the input beat
  hm_fft_position #(
      .LaneWidth  (LaneWidth),
      .VectorWidth(MaxLog2)
  ) u_in_position (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .lanes_i (lanes_i),
      .valid_i (in_valid_i),
      .first_i (in_first_i),
      .lane_o  (in_lane),
      .vector_o(in_vector)
  );

  // Select the butterfly mode
  assign second_half = in_valid_i && in_vector[SpanLog2];
  if (HasPairBit) begin : g_pair_bit
    assign rotate = SecondOfPair && !lone && second_half && in_vector[SpanLog2+1];
  end else begin : g_no_pair_bit
    assign rotate = 1'b0;
  end

  // Rotate by -j on the lower branch of a pair
  always_comb begin
    sample = '0;
    if (in_valid_i) begin
      if (rotate) begin
        sample.re = OutWidth'(in_im_i);
        sample.im = -OutWidth'(in_re_i);
      end else begin
        sample.re = OutWidth'(in_re_i);
        sample.im = OutWidth'(in_im_i);
      end
    end
  end

  // Butterfly against the delay line
  always_comb begin
    if (second_half) begin
      butterfly.re = line_out.re + sample.re;
      butterfly.im = line_out.im + sample.im;
      line_in.re   = line_out.re - sample.re;
      line_in.im   = line_out.im - sample.im;
    end else begin
      butterfly = line_out;
      line_in   = sample;
    end
  end

  hm_fft_delay #(
      .Width    ($bits(word_t)),
      .MaxLength(MaxLength),
      .Unit     (1 << SpanLog2)
  ) u_line (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .length_i(length),
      .in_i    (line_in),
      .out_o   (line_out)
  );

  always_ff @(posedge clk_i) begin
    butterfly_q <= butterfly;
  end

  // Pass the drop marker on beside the output run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q      <= 1'b0;
      drop_here_q <= 1'b0;
    end else begin
      drop_q      <= in_drop_i;
      drop_here_q <= drop_running;
    end
  end

  // Drop a frame that stopped short, before or after its output run has started.
  // The drop marker follows the last beat of the frame, so the run it ends is
  // always that frame's own.
  assign drop_pending = in_drop_i && in_drop_here_i && pending_q;
  assign drop_running = in_drop_i && in_drop_here_i && !pending_q;

  // Time the frame at the butterfly output
  assign mid_start = pending_q && (countdown_q == '0) && !drop_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      countdown_q <= '0;
    end else if (in_valid_i && in_first_i) begin
      pending_q   <= 1'b1;
      countdown_q <= length - 1'b1;
    end else if (drop_pending) begin
      pending_q <= 1'b0;
    end else if (pending_q) begin
      pending_q   <= (countdown_q != '0);
      countdown_q <= countdown_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q  <= 1'b0;
      mid_first_q  <= 1'b0;
      mid_lane_q   <= '0;
      mid_vector_q <= '0;
      remaining_q  <= '0;
    end else if (mid_start) begin
      mid_valid_q  <= 1'b1;
      mid_first_q  <= 1'b1;
      mid_lane_q   <= '0;
      mid_vector_q <= '0;
      remaining_q  <= beats_i - 1'b1;
    end else if (drop_running) begin
      mid_valid_q <= 1'b0;
      mid_first_q <= 1'b0;
      remaining_q <= '0;
    end else begin
      mid_first_q <= 1'b0;
      if (mid_valid_q) begin
        mid_valid_q <= (remaining_q != '0);
        remaining_q <= remaining_q - 1'b1;
        if (mid_lane_q + 1'b1 >= lanes_i) begin
          mid_lane_q   <= '0;
          mid_vector_q <= mid_vector_q + 1'b1;
        end else begin
          mid_lane_q <= mid_lane_q + 1'b1;
        end
      end
    end
  end

  if (HasTwiddle) begin : g_twiddle
    logic [TableLog2-1:0] twiddle_index;
    logic [TableLog2-1:0] lone_index;
    logic [TableLog2-1:0] pair_index;
    logic [SpanLog2+1:0] offset;
    // The top bit is unused in the first stage of an odd-sized build, which
    // is always a lone radix-2 stage
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SpanLog2+1:0] offset_product;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [TwiddleWidth-1:0] twiddle_re;
    logic signed [TwiddleWidth-1:0] twiddle_im;
    logic signed [TwiddleWidth:0] twiddle_sum;
    logic signed [TwiddleWidth:0] twiddle_difference;
    word_t delayed;
    logic [3:0] side;
    logic [MaxLog2:0] mid_vector_wide;

    // Exponent of the lone radix-2 stage
    assign lone_index = mid_vector_q[SpanLog2] ?
        TableLog2'(TableLog2'(mid_vector_q[SpanLog2-1:0]) << (TableLog2 - LoneLog2)) : '0;

    // Exponent at the end of a radix-2^2 pair
    assign mid_vector_wide = {1'b0, mid_vector_q};
    assign offset = (SpanLog2 + 2)'(mid_vector_q[SpanLog2-1:0]);
    assign offset_product = (mid_vector_wide[SpanLog2+1] ? offset : '0) +
        (mid_vector_wide[SpanLog2] ? (offset << 1) : '0);
    assign pair_index = TableLog2'(TableLog2'(offset_product) << PairShift);

    assign twiddle_index = lone ? lone_index : pair_index;

    hm_fft_twiddle u_twiddle (
        .clk_i  (clk_i),
        .index_i(twiddle_index),
        .re_o   (twiddle_re),
        .im_o   (twiddle_im)
    );

    hm_delay #(
        .Width($bits(word_t)),
        .Depth(2)
    ) u_data_delay (
        .clk_i(clk_i),
        .d_i  (butterfly_q),
        .q_o  (delayed)
    );

    // Pre-add the twiddle ahead of the operand registers
    assign twiddle_sum = (TwiddleWidth + 1)'(twiddle_re) + (TwiddleWidth + 1)'(twiddle_im);
    assign twiddle_difference = (TwiddleWidth + 1)'(twiddle_im) - (TwiddleWidth + 1)'(twiddle_re);

    hm_twiddle_mult #(
        .DataWidth(OutWidth),
        .CoefWidth(TwiddleWidth),
        .PairWidth(TwiddleWidth + 1),
        .Shift    (TwiddleShift)
    ) u_rotate (
        .clk_i   (clk_i),
        .a_re_i  (delayed.re),
        .a_im_i  (delayed.im),
        .w_re_i  (twiddle_re),
        .w_sum_i (twiddle_sum),
        .w_diff_i(twiddle_difference),
        .p_re_o  (out_re_o),
        .p_im_o  (out_im_o)
    );

    hm_valid_delay #(
        .Width(4),
        .Depth(TwiddleLatency)
    ) u_side_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   ({mid_valid_q, mid_first_q, drop_q, drop_here_q}),
        .q_o   (side)
    );

    assign out_valid_o     = side[3];
    assign out_first_o     = side[2];
    assign out_drop_o      = side[1];
    assign out_drop_here_o = side[0];

  end else begin : g_plain
    assign out_re_o        = butterfly_q.re;
    assign out_im_o        = butterfly_q.im;
    assign out_valid_o     = mid_valid_q;
    assign out_first_o     = mid_first_q;
    assign out_drop_o      = drop_q;
    assign out_drop_here_o = drop_here_q;
  end

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Frame positions in range
  a_mid_lane_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) mid_valid_q |-> mid_lane_q < lanes_i);

  // A frame ends before the next one enters
  a_frame_end :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_valid_i && (in_lane + 1'b1 >= lanes_i) &&
      ((32'(in_vector) + 1) == (32'(1) << log2_i)) |=> !in_valid_i || in_first_i);

  // One frame start in flight through the delay line
  a_single_pending :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_valid_i && in_first_i |-> !pending_q || mid_start);

  // Frames enter on consecutive clocks
  a_frame_contiguous :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      mid_valid_q && remaining_q != '0 && !drop_running |=> mid_valid_q);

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

  // A drop ends a running output run, and never meets a frame start
  a_drop_run :
  assert property (@(posedge clk_i) disable iff (checks_off || !reset_seen_q)
      drop_running |-> mid_valid_q);
  a_drop_apart :
  assert property (@(posedge clk_i) disable iff (checks_off || !reset_seen_q)
      in_drop_i && in_drop_here_i |-> !in_valid_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
