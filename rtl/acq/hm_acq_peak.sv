// Metric peak search over the hypothesis transforms

module hm_acq_peak
  import hm_pkg::*;
#(
    localparam int unsigned Lanes      = 4,
    localparam int unsigned MaxPasses  = 4,
    localparam int unsigned PassWidth  = 2,
    localparam int unsigned LaneWidth  = 2,
    localparam int unsigned DataWidth  = 16,
    localparam int unsigned WordWidth  = 2 * DataWidth,
    localparam int unsigned NormWidth  = 16,
    localparam int unsigned PowerWidth = 32
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    clear_i,
    input  logic [HmFftLog2Width-1:0]                               fft_log2_i,
    input  logic [       PassWidth:0]                               passes_i,
    input  logic                                                    in_valid_i,
    input  logic [       2*Lanes-1:0][WordWidth-1:0]                in_data_i,
    input  logic [     MaxPasses-1:0][    Lanes-1:0][NormWidth-1:0] norm_i,
    input  logic [     MaxPasses-1:0]                               norm_valid_i,
    output logic                                                    done_o,
    output logic [     PassWidth-1:0]                               best_pass_o,
    output logic [     LaneWidth-1:0]                               best_lane_o,
    output logic [    HmBinWidth-1:0]                               best_bin_o,
    output logic [ HmMetricWidth-1:0]                               metric_o,
    output logic                                                    nonzero_o
);

  localparam int unsigned SquareWidth = 2 * DataWidth;
  localparam int unsigned NormSquareWidth = 2 * NormWidth;
  localparam int unsigned CrossWidth = PowerWidth + NormSquareWidth + 2;
  localparam int unsigned MetricFraction = 16;
  localparam int unsigned DivWidth = PowerWidth + MetricFraction;
  localparam int unsigned IndexWidth = HmMaxFftLog2 - 1;
  localparam int unsigned PowerLatency = 3;
  localparam logic [HmMetricWidth-1:0] MetricMax = '1;

  typedef enum logic [2:0] {
    CmpIdle,
    CmpSquare,
    CmpProduct,
    CmpDecide,
    CmpDivide,
    CmpWait
  } compare_state_e;

  typedef struct packed {
    logic [PowerWidth-1:0] power;
    logic [HmBinWidth-1:0] bin;
  } peak_t;

  logic [IndexWidth-1:0] out_index_q;
  logic [IndexWidth-1:0] index_delayed;
  logic valid_delayed;
  logic [IndexWidth-1:0] last_index;
  logic [IndexWidth-1:0] reversed;
  logic [IndexWidth-1:0] spectral;
  logic [HmBinWidth-1:0] even_bin;
  logic frame_last;
  logic [PowerWidth-1:0] power_q[2*Lanes];
  peak_t lane_max_q[Lanes];
  peak_t lane_next[Lanes];
  peak_t frame_best_q[Lanes];
  logic frame_ready_q;
  logic [PassWidth:0] frame_count_q;
  logic [PassWidth-1:0] compare_pass_q;
  logic compare_final_q;
  compare_state_e state_q;
  logic [1:0] wait_q;
  logic [LaneWidth-1:0] lane_q;
  logic have_best_q;
  logic [PowerWidth-1:0] best_power_q;
  logic [NormSquareWidth-1:0] best_square_q;
  logic [HmBinWidth-1:0] best_bin_q;
  logic [PassWidth-1:0] best_pass_q;
  logic [LaneWidth-1:0] best_lane_q;
  logic [NormWidth-1:0] lane_norm;
  logic [NormSquareWidth-1:0] lane_square_q;
  logic signed [CrossWidth/2-1:0] cross_a;
  logic signed [CrossWidth/2-1:0] cross_b;
  logic signed [CrossWidth-1:0] cross_p;
  logic signed [CrossWidth-1:0] cross_lane_q;
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic signed [DivWidth-1:0] quotient;
  logic done_q;
  logic [HmMetricWidth-1:0] metric_q;

  // Power of every output, exact
  for (genvar c = 0; c < 2 * Lanes; c++) begin : g_power
    logic signed [SquareWidth-1:0] re_square;
    logic signed [SquareWidth-1:0] im_square;

    hm_mult #(
        .AWidth(DataWidth),
        .BWidth(DataWidth)
    ) u_re_square (
        .clk_i(clk_i),
        .a_i  (in_data_i[c][WordWidth-1:DataWidth]),
        .b_i  (in_data_i[c][WordWidth-1:DataWidth]),
        .p_o  (re_square)
    );

    hm_mult #(
        .AWidth(DataWidth),
        .BWidth(DataWidth)
    ) u_im_square (
        .clk_i(clk_i),
        .a_i  (in_data_i[c][DataWidth-1:0]),
        .b_i  (in_data_i[c][DataWidth-1:0]),
        .p_o  (im_square)
    );

    always_ff @(posedge clk_i) begin
      power_q[c] <= PowerWidth'(re_square) + PowerWidth'(im_square);
    end
  end

  // Output index within the frame
  assign last_index = IndexWidth'((1 << (fft_log2_i - 1)) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
    end else if (clear_i) begin
      out_index_q <= '0;
    end else if (in_valid_i) begin
      out_index_q <= (out_index_q == last_index) ? '0 : out_index_q + 1'b1;
    end
  end

  hm_delay #(
      .Width(IndexWidth),
      .Depth(PowerLatency)
  ) u_index_delay (
      .clk_i(clk_i),
      .d_i  (out_index_q),
      .q_o  (index_delayed)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(PowerLatency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (in_valid_i && !clear_i),
      .q_o   (valid_delayed)
  );

  // Output o carries bin bitrev(o) of the half-length transform
  always_comb begin
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      reversed[b] = index_delayed[IndexWidth-1-b];
    end
  end

  assign spectral   = reversed >> (HmFftLog2Width'(HmMaxFftLog2) - fft_log2_i);
  assign even_bin   = HmBinWidth'({spectral, 1'b0});
  assign frame_last = valid_delayed && (index_delayed == last_index);

  // Lane maxima, even output first on a tie
  for (genvar i = 0; i < Lanes; i++) begin : g_lane_max
    peak_t candidate;
    logic [HmBinWidth-1:0] lane_bin;
    logic replace;

    // Lanes 1 and 3 leave the transform in reverse output order, so they
    // take their bin from the mirrored index and keep the last of equal
    // values, which is the first in output order.
    if (i % 2 == 1) begin : g_reverse
      assign lane_bin = HmBinWidth'({spectral ^ last_index, 1'b0});
      assign replace  = candidate.power >= lane_max_q[i].power;
    end else begin : g_forward
      assign lane_bin = even_bin;
      assign replace  = candidate.power > lane_max_q[i].power;
    end

    always_comb begin
      if (power_q[2*i] >= power_q[2*i+1]) begin
        candidate = '{power: power_q[2*i], bin: lane_bin};
      end else begin
        candidate = '{power: power_q[2*i+1], bin: lane_bin | HmBinWidth'(1)};
      end
    end

    always_comb begin
      if (index_delayed == '0 || replace) begin
        lane_next[i] = candidate;
      end else begin
        lane_next[i] = lane_max_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_delayed) begin
        lane_max_q[i] <= lane_next[i];
      end
      if (frame_last) begin
        frame_best_q[i] <= lane_next[i];
      end
    end
  end

  // Frames
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_ready_q <= 1'b0;
      frame_count_q <= '0;
    end else if (clear_i) begin
      frame_ready_q <= 1'b0;
      frame_count_q <= '0;
    end else begin
      frame_ready_q <= frame_last;
      if (frame_last) begin
        frame_count_q <= frame_count_q + 1'b1;
      end
    end
  end

  // Cross-multiplied comparison of each lane with the best so far. One
  // three-stage multiplier takes the lane square, the lane product and the
  // best product in turn. The best product takes the square straight from
  // the multiplier output in the clock it appears.
  assign lane_norm = norm_i[compare_pass_q][lane_q];

  always_comb begin
    if (state_q == CmpSquare && wait_q == '0) begin
      cross_a = (CrossWidth / 2)'({1'b0, lane_norm});
      cross_b = (CrossWidth / 2)'({1'b0, lane_norm});
    end else if (state_q == CmpSquare) begin
      cross_a = (CrossWidth / 2)'({1'b0, frame_best_q[lane_q].power});
      cross_b = (CrossWidth / 2)'({1'b0, best_square_q});
    end else begin
      cross_a = (CrossWidth / 2)'({1'b0, best_power_q});
      cross_b = (CrossWidth / 2)'({1'b0, NormSquareWidth'(cross_p)});
    end
  end

  hm_acq_wide_mult #(
      .AWidth(CrossWidth / 2),
      .BWidth(CrossWidth / 2)
  ) u_cross (
      .clk_i(clk_i),
      .a_i  (cross_a),
      .b_i  (cross_b),
      .p_o  (cross_p)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CmpIdle;
      wait_q          <= '0;
      lane_q          <= '0;
      compare_pass_q  <= '0;
      compare_final_q <= 1'b0;
      have_best_q     <= 1'b0;
      done_q          <= 1'b0;
    end else if (clear_i) begin
      state_q         <= CmpIdle;
      wait_q          <= '0;
      lane_q          <= '0;
      compare_pass_q  <= '0;
      compare_final_q <= 1'b0;
      have_best_q     <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        CmpIdle: begin
          if (frame_ready_q) begin
            state_q         <= CmpSquare;
            lane_q          <= '0;
            wait_q          <= '0;
            compare_pass_q  <= PassWidth'(frame_count_q - 1'b1);
            compare_final_q <= frame_count_q == passes_i;
          end
        end
        CmpSquare: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd2) begin
            state_q <= CmpProduct;
            wait_q  <= '0;
          end
        end
        CmpProduct: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd2) begin
            state_q <= CmpDecide;
            wait_q  <= '0;
          end
        end
        CmpDecide: begin
          have_best_q <= 1'b1;
          if (lane_q == LaneWidth'(Lanes - 1)) begin
            state_q <= compare_final_q ? CmpDivide : CmpIdle;
          end else begin
            state_q <= CmpSquare;
            lane_q  <= lane_q + 1'b1;
          end
        end
        CmpDivide: begin
          state_q <= CmpWait;
        end
        CmpWait: begin
          if (best_square_q == '0 || divide_done) begin
            state_q <= CmpIdle;
            done_q  <= 1'b1;
          end
        end
        default: begin
          state_q <= CmpIdle;
        end
      endcase
    end
  end

  // Keep the lane square and the best
  always_ff @(posedge clk_i) begin
    if (state_q == CmpProduct && wait_q == '0) begin
      lane_square_q <= NormSquareWidth'(cross_p);
    end
    if (state_q == CmpProduct && wait_q == 2'd1) begin
      cross_lane_q <= cross_p;
    end
    if (state_q == CmpDecide && (!have_best_q || cross_lane_q > cross_p)) begin
      best_power_q  <= frame_best_q[lane_q].power;
      best_square_q <= lane_square_q;
      best_bin_q    <= frame_best_q[lane_q].bin;
      best_pass_q   <= compare_pass_q;
      best_lane_q   <= lane_q;
    end
  end

  // Peak metric, one division per decision
  assign divide_start = (state_q == CmpDivide) && (best_square_q != '0);

  hm_divider #(
      .Width(DivWidth)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i(DivWidth'({best_power_q, MetricFraction'(0)})),
      .divisor_i (DivWidth'(best_square_q)),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .quotient_o(quotient)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == CmpWait) begin
      if (best_square_q == '0) begin
        metric_q <= '0;
      end else if (quotient > DivWidth'(MetricMax)) begin
        metric_q <= MetricMax;
      end else begin
        metric_q <= quotient[HmMetricWidth-1:0];
      end
    end
  end

  assign done_o      = done_q;
  assign best_pass_o = best_pass_q;
  assign best_lane_o = best_lane_q;
  assign best_bin_o  = best_bin_q;
  assign metric_o    = metric_q;
  assign nonzero_o   = best_square_q != '0;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // The norms of a pass are ready before its frame leaves
  a_norm_ready :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) state_q == CmpSquare |->
      norm_valid_i[compare_pass_q]);
  // A frame ends only while the comparator is idle
  a_compare_in_time :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) frame_ready_q |->
      state_q == CmpIdle);
  a_frames_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) frame_last |->
      frame_count_q < passes_i);
  a_divider_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) divide_start |-> !divide_busy);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
