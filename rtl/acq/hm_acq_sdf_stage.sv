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
  if (Delay == 1) begin : g_delay_reg
    logic [Channels-1:0][WordWidth-1:0] delay_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        delay_q <= store;
      end
    end

    assign delayed = delay_q;
  end else begin : g_delay_ram
    localparam int unsigned FlopBits = 4096;
    localparam bit Prefetch = (Delay * Channels * WordWidth) > FlopBits;

    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] write_ptr_next;
    logic [PtrWidth-1:0] read_ptr;
    logic [Channels-1:0][WordWidth-1:0] read_word;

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

    if (Prefetch) begin : g_prefetch
      logic [Channels-1:0][WordWidth-1:0] head_q;

      // Read the entry after the next one and register it at the next input.
      // A macro read word is too late in the cycle for the butterfly adders.
      assign read_ptr = write_ptr_next + 1'b1;

      always_ff @(posedge clk_i) begin
        if (in_valid_i) begin
          head_q <= read_word;
        end
      end

      assign delayed = head_q;
    end else begin : g_direct
      // Read the oldest word one clock ahead of the next input
      assign read_ptr = write_ptr_next;
      assign delayed  = read_word;
    end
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
    assign store[c] = second_half ? difference : in_data_i[c];
    assign candidate[c] = second_half ? sum : delayed[c];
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
    hm_delay #(
        .Width(Channels * WordWidth),
        .Depth(MultLatency)
    ) u_unity_delay (
        .clk_i(clk_i),
        .d_i  (candidate_q),
        .q_o  (out_data_o)
    );

  end else begin : g_twiddle
    logic [TwiddleIndexWidth-1:0] twiddle_index;
    logic signed [CoefWidth-1:0] twiddle_re;
    logic signed [CoefWidth-1:0] twiddle_im;

    // Twiddle of the differences, unity for the sums
    assign twiddle_index = second_half ? '0 :
        TwiddleIndexWidth'({count_q[Stage-1:0], TwiddleShift'(0)});

    hm_acq_twiddle u_twiddle (
        .clk_i  (clk_i),
        .index_i(twiddle_index),
        .re_o   (twiddle_re),
        .im_o   (twiddle_im)
    );

    for (genvar c = 0; c < Channels; c++) begin : g_rotate
      logic signed [DataWidth-1:0] rotated_re;
      logic signed [DataWidth-1:0] rotated_im;

      hm_cmult #(
          .AWidth   (DataWidth),
          .BWidth   (CoefWidth),
          .OutWidth (DataWidth),
          .Shift    (CoefFraction),
          .Conjugate(1'b0)
      ) u_rotate (
          .clk_i (clk_i),
          .a_re_i(candidate_q[c][WordWidth-1:DataWidth]),
          .a_im_i(candidate_q[c][DataWidth-1:0]),
          .b_re_i(twiddle_re),
          .b_im_i(twiddle_im),
          .p_re_o(rotated_re),
          .p_im_o(rotated_im)
      );

      assign out_data_o[c] = {rotated_re, rotated_im};
    end
  end

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (candidate_valid_q && !clear_i),
      .q_o   (out_valid_o)
  );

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
  end

  a_in_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(in_valid_i));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'(count_q) < 2 * Delay);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
