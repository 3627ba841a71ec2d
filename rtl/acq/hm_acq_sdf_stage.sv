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
  logic [TwiddleIndexWidth-1:0] twiddle_index;
  logic signed [CoefWidth-1:0] twiddle_re;
  logic signed [CoefWidth-1:0] twiddle_im;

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
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
      end else if (clear_i) begin
        write_ptr_q <= '0;
      end else if (in_valid_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end

    // Read one entry ahead so the oldest word is ready with the next input
    assign read_ptr = in_valid_i ? write_ptr_q + 1'b1 : write_ptr_q;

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
        .rdata_o(delayed)
    );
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

  // Twiddle of the differences, unity for the sums
  if (Stage == 0) begin : g_index_unity
    assign twiddle_index = '0;
  end else begin : g_index
    assign twiddle_index = second_half ? '0 :
        TwiddleIndexWidth'({count_q[Stage-1:0], TwiddleShift'(0)});
  end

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
  // Enable the checks from the first edge after reset. The flag is set up by
  // its declaration because the first evaluation samples the power-up state.
  /* verilator lint_off PROCASSINIT */
  logic checks_on_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Parameter checks
  initial begin
    assert (Stage <= TwiddleIndexWidth - 1)
    else $fatal(1, "hm_acq_sdf_stage: Stage beyond the twiddle table");
  end

  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) !$isunknown(in_valid_i));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) 32'(count_q) < 2 * Delay);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
