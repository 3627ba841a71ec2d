// Delay-feedback butterfly stage for the hypothesis engine

module hm_acq_sdf_stage #(
    parameter  int unsigned Stage     = 0,
    parameter  int unsigned Channels  = 8,
    parameter  int unsigned DataWidth = 16,
    localparam int unsigned WordWidth = 2 * DataWidth
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               in_valid_i,
    input  logic [Channels-1:0][WordWidth-1:0] in_data_i,
    output logic                               out_valid_o,
    output logic [Channels-1:0][WordWidth-1:0] out_data_o
);

  localparam int unsigned Delay = 2 ** Stage;
  localparam int unsigned CountWidth = Stage + 1;
  localparam int unsigned PtrWidth = hm_pkg::hm_clog2(Delay);
  localparam int unsigned TwiddleIndexWidth = 10;
  localparam int unsigned TwiddleShift = TwiddleIndexWidth - Stage;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned CoefFraction = 14;
  localparam int unsigned MultLatency = 4;
  localparam int unsigned OutLatency = Stage == 0 ? 0 : Stage == 1 ? 1 : MultLatency;
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned Pairs = Channels / 2;
  localparam logic signed [DataWidth:0] DataMax = (DataWidth + 1)'(2 ** (DataWidth - 1) - 1);
  localparam logic signed [DataWidth:0] DataMin = -(DataWidth + 1)'(2 ** (DataWidth - 1));

  logic [CountWidth-1:0] count_q;
  logic primed_q;
  logic second_half;
  logic [Channels-1:0][WordWidth-1:0] delayed;
  logic [Channels-1:0][WordWidth-1:0] store;
  logic [Channels-1:0][WordWidth-1:0] candidate;
  logic [Channels-1:0][WordWidth-1:0] candidate_q;
  logic candidate_valid_q;

  // Round half up by one bit and saturate
  function automatic logic [DataWidth-1:0] halve(input logic signed [DataWidth:0] value);
    logic signed [DataWidth+1:0] rounded;
    rounded = ((DataWidth + 2)'(value) + (DataWidth + 2)'(1)) >>> 1;
    if (rounded > (DataWidth + 2)'(DataMax)) begin
      return DataMax[DataWidth-1:0];
    end else if (rounded < (DataWidth + 2)'(DataMin)) begin
      return DataMin[DataWidth-1:0];
    end
    return rounded[DataWidth-1:0];
  endfunction

  // Channels 2, 3, 6 and 7 keep their sums in the delay line and send their
  // differences at once. Each of them then shares one twiddle multiplier with
  // the channel two below it, whose differences leave in the other half.
  function automatic bit swapped(input int unsigned channel);
    return (channel / 2) % 2 == 1;
  endfunction

  assign second_half = count_q[Stage];

  // Block position and priming
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      primed_q <= 1'b0;
    end else if (clear_i) begin
      count_q  <= '0;
      primed_q <= 1'b0;
    end else if (in_valid_i) begin
      count_q <= count_q + 1'b1;
      if (second_half) begin
        primed_q <= 1'b1;
      end
    end
  end

  // Delay line
  if (Delay * Channels * WordWidth <= FlopBits) begin : g_delay_flops
    logic [Channels-1:0][WordWidth-1:0] line_q[Delay];

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        line_q[0] <= store;
        for (int unsigned i = 1; i < Delay; i++) begin
          line_q[i] <= line_q[i-1];
        end
      end
    end

    assign delayed = line_q[Delay-1];
  end else begin : g_delay_ram
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] write_ptr_next;
    logic [PtrWidth-1:0] read_ptr;
    logic [Channels-1:0][WordWidth-1:0] read_word;
    logic [Channels-1:0][WordWidth-1:0] head_q;

    assign write_ptr_next = clear_i ? '0 : (in_valid_i ? write_ptr_q + 1'b1 : write_ptr_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
      end else begin
        write_ptr_q <= write_ptr_next;
      end
    end

    hm_ram_1r1w #(
        .Depth(Delay),
        .Width(Channels * WordWidth)
    ) u_delay (
        .clk_i  (clk_i),
        .wen_i  (in_valid_i),
        .waddr_i(write_ptr_q),
        .wdata_i(store),
        .ren_i  (1'b1),
        .raddr_i(read_ptr),
        .rdata_o(read_word)
    );

    // Read the entry after the next one and register it at the next input.
    // A macro read word is too late in the cycle for the butterfly adders.
    assign read_ptr = write_ptr_next + 1'b1;

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        head_q <= read_word;
      end
    end

    assign delayed = head_q;
  end

  // Butterfly
  for (genvar c = 0; c < Channels; c++) begin : g_butterfly
    logic signed [DataWidth-1:0] a_re;
    logic signed [DataWidth-1:0] a_im;
    logic signed [DataWidth-1:0] b_re;
    logic signed [DataWidth-1:0] b_im;
    logic [WordWidth-1:0] sum;
    logic [WordWidth-1:0] difference;

    assign a_re = delayed[c][WordWidth-1:DataWidth];
    assign a_im = delayed[c][DataWidth-1:0];
    assign b_re = in_data_i[c][WordWidth-1:DataWidth];
    assign b_im = in_data_i[c][DataWidth-1:0];
    assign sum = {
      halve((DataWidth + 1)'(a_re) + (DataWidth + 1)'(b_re)),
      halve((DataWidth + 1)'(a_im) + (DataWidth + 1)'(b_im))
    };
    assign difference = {
      halve((DataWidth + 1)'(a_re) - (DataWidth + 1)'(b_re)),
      halve((DataWidth + 1)'(a_im) - (DataWidth + 1)'(b_im))
    };

    if (swapped(c)) begin : g_swapped
      assign store[c]     = second_half ? sum : in_data_i[c];
      assign candidate[c] = second_half ? difference : delayed[c];
    end else begin : g_straight
      assign store[c]     = second_half ? difference : in_data_i[c];
      assign candidate[c] = second_half ? sum : delayed[c];
    end
  end

  // Register the stage output ahead of the twiddle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= in_valid_i && !clear_i && (second_half || primed_q);
    end
  end

  always_ff @(posedge clk_i) begin
    candidate_q <= candidate;
  end

  if (Stage == 0) begin : g_unity
    // Skip the multiplier, whose every twiddle is one
    assign out_data_o = candidate_q;

  end else if (Stage == 1) begin : g_quarter
    logic second_half_q;
    logic position_q;
    logic [Channels-1:0][WordWidth-1:0] turned;

    always_ff @(posedge clk_i) begin
      second_half_q <= second_half;
      position_q    <= count_q[0];
    end

    // Turn the second difference of each block by -j, whose product rounds
    // to (im, -re) with the negation saturated
    for (genvar c = 0; c < Channels; c++) begin : g_turn
      logic signed [DataWidth-1:0] in_re;
      logic signed [DataWidth-1:0] in_im;
      logic signed [DataWidth-1:0] negated_re;
      logic is_difference;

      assign in_re = candidate_q[c][WordWidth-1:DataWidth];
      assign in_im = candidate_q[c][DataWidth-1:0];
      assign negated_re = (in_re == DataMin[DataWidth-1:0]) ? DataMax[DataWidth-1:0] : -in_re;
      assign is_difference = swapped(c) ? second_half_q : !second_half_q;
      assign turned[c] = (is_difference && position_q) ? {in_im, negated_re} : candidate_q[c];
    end

    always_ff @(posedge clk_i) begin
      out_data_o <= turned;
    end

  end else begin : g_twiddle
    logic [TwiddleIndexWidth-1:0] twiddle_index;
    logic signed [CoefWidth-1:0] twiddle_re;
    logic signed [CoefWidth-1:0] twiddle_sum;
    logic signed [CoefWidth-1:0] twiddle_diff;
    logic second_half_q;
    logic swap_out;

    always_ff @(posedge clk_i) begin
      second_half_q <= second_half;
    end

    // Twiddle of the differences, read one clock ahead
    assign twiddle_index = TwiddleIndexWidth'({count_q[Stage-1:0], TwiddleShift'(0)});

    hm_acq_twiddle u_twiddle (
        .clk_i  (clk_i),
        .index_i(twiddle_index),
        .re_o   (twiddle_re),
        .sum_o  (twiddle_sum),
        .diff_o (twiddle_diff)
    );

    hm_delay #(
        .Width(1),
        .Depth(MultLatency)
    ) u_half_delay (
        .clk_i(clk_i),
        .d_i  (second_half_q),
        .q_o  (swap_out)
    );

    // One multiplier per pair, the sums pass beside it
    for (genvar p = 0; p < Pairs; p++) begin : g_pair
      localparam int unsigned Straight = 4 * (p / 2) + p % 2;
      localparam int unsigned Swapped = Straight + 2;

      logic [WordWidth-1:0] turn_in;
      logic [WordWidth-1:0] pass_in;
      logic [WordWidth-1:0] pass_out;
      logic signed [DataWidth-1:0] rotated_re;
      logic signed [DataWidth-1:0] rotated_im;

      assign turn_in = second_half_q ? candidate_q[Swapped] : candidate_q[Straight];
      assign pass_in = second_half_q ? candidate_q[Straight] : candidate_q[Swapped];

      hm_twiddle_mult #(
          .DataWidth(DataWidth),
          .CoefWidth(CoefWidth),
          .PairWidth(CoefWidth),
          .Shift    (CoefFraction)
      ) u_rotate (
          .clk_i   (clk_i),
          .a_re_i  (turn_in[WordWidth-1:DataWidth]),
          .a_im_i  (turn_in[DataWidth-1:0]),
          .w_re_i  (twiddle_re),
          .w_sum_i (twiddle_sum),
          .w_diff_i(twiddle_diff),
          .p_re_o  (rotated_re),
          .p_im_o  (rotated_im)
      );

      hm_delay #(
          .Width(WordWidth),
          .Depth(MultLatency)
      ) u_pass_delay (
          .clk_i(clk_i),
          .d_i  (pass_in),
          .q_o  (pass_out)
      );

      assign out_data_o[Straight] = swap_out ? pass_out : {rotated_re, rotated_im};
      assign out_data_o[Swapped]  = swap_out ? {rotated_re, rotated_im} : pass_out;
    end
  end

  if (OutLatency == 0) begin : g_valid_now
    assign out_valid_o = candidate_valid_q && !clear_i;
  end else begin : g_valid_delay
    hm_valid_delay #(
        .Width(1),
        .Depth(OutLatency)
    ) u_valid_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (candidate_valid_q && !clear_i),
        .q_o   (out_valid_o)
    );
  end

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Parameter checks
  initial begin
    assert (Stage <= TwiddleIndexWidth - 1)
    else $fatal(1, "hm_acq_sdf_stage: Stage beyond the twiddle table");
    assert (Channels % 4 == 0)
    else $fatal(1, "hm_acq_sdf_stage: channels must come in groups of four");
  end

  a_in_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(in_valid_i));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'(count_q) < 2 * Delay);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
