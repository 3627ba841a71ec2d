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
  localparam int unsigned IndexWidth = HmMaxFftLog2 - 1;
  localparam int unsigned PowerLatency = 3;
  localparam int unsigned CompareLatency = 3;
  localparam int unsigned Issues = 5;
  localparam int unsigned Comparisons = 2 * Issues;
  localparam int unsigned DecideStep = Issues + CompareLatency;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned IssueWidth = 3;
  localparam int unsigned Nodes = Lanes + 1;
  localparam logic [2:0] NodeBest = 3'(Lanes);

  typedef enum logic [1:0] {
    CmpIdle,
    CmpRun,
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
  logic [StepWidth-1:0] step_q;
  logic have_best_q;
  logic [PowerWidth-1:0] best_power_q;
  logic [NormSquareWidth-1:0] best_square_q;
  logic [HmBinWidth-1:0] best_bin_q;
  logic [PassWidth-1:0] best_pass_q;
  logic [LaneWidth-1:0] best_lane_q;
  logic [PassWidth-1:0] frame_pass;
  logic [NormSquareWidth-1:0] frame_square_q[Lanes];
  logic [PowerWidth-1:0] node_power[Nodes];
  logic [NormSquareWidth-1:0] node_square[Nodes];
  logic issue_valid;
  logic [IssueWidth-1:0] issue_index;
  logic [2:0] pair_node[2][2];
  logic [1:0] beats;
  logic arrive_valid;
  logic [IssueWidth-1:0] arrive_index;
  logic [Comparisons-1:0] beats_q;
  logic [2:0] winner;
  logic decide;
  logic metric_done;
  logic [HmMetricWidth-1:0] metric_value;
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

  // Square the lane norms of the frame that is leaving. The norms are
  // complete long before the frame, so the squares are ready at its end.
  assign frame_pass = frame_count_q[PassWidth-1:0];

  for (genvar i = 0; i < Lanes; i++) begin : g_square
    logic signed [NormWidth:0] norm;
    // The square of a 16-bit norm leaves the two top bits at zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*NormWidth+1:0] square;
    /* verilator lint_on UNUSEDSIGNAL */

    assign norm = {1'b0, norm_i[frame_pass][i]};

    hm_mult #(
        .AWidth(NormWidth + 1),
        .BWidth(NormWidth + 1)
    ) u_square (
        .clk_i(clk_i),
        .a_i  (norm),
        .b_i  (norm),
        .p_o  (square)
    );

    always_ff @(posedge clk_i) begin
      if (frame_last) begin
        frame_square_q[i] <= square[NormSquareWidth-1:0];
      end
    end
  end

  // Nodes 0 to 3 are the lanes of the frame, node 4 the best of the earlier passes
  for (genvar i = 0; i < Lanes; i++) begin : g_node
    assign node_power[i]  = frame_best_q[i].power;
    assign node_square[i] = frame_square_q[i];
  end

  assign node_power[NodeBest] = best_power_q;
  assign node_square[NodeBest] = best_square_q;

  // Issue two comparisons per clock, lanes against the best of the earlier
  // passes first, then lanes against the lower lanes of the same pass
  assign issue_valid = (state_q == CmpIdle && frame_ready_q) ||
      (state_q == CmpRun && step_q < StepWidth'(Issues));
  assign issue_index = (state_q == CmpIdle) ? '0 : IssueWidth'(step_q);

  always_comb begin
    unique case (issue_index)
      IssueWidth'(0): begin
        pair_node = '{'{NodeBest, 3'd0}, '{NodeBest, 3'd1}};
      end
      IssueWidth'(1): begin
        pair_node = '{'{NodeBest, 3'd2}, '{NodeBest, 3'd3}};
      end
      IssueWidth'(2): begin
        pair_node = '{'{3'd0, 3'd1}, '{3'd0, 3'd2}};
      end
      IssueWidth'(3): begin
        pair_node = '{'{3'd0, 3'd3}, '{3'd1, 3'd2}};
      end
      default: begin
        pair_node = '{'{3'd1, 3'd3}, '{3'd2, 3'd3}};
      end
    endcase
  end

  // Each comparison asks whether the later node beats the earlier one:
  // P_later G_earlier^2 > P_earlier G_later^2
  for (genvar c = 0; c < 2; c++) begin : g_compare
    logic [PowerWidth-1:0] earlier_power;
    logic [NormSquareWidth-1:0] earlier_square;
    logic [PowerWidth-1:0] later_power;
    logic [NormSquareWidth-1:0] later_square;
    logic signed [CrossWidth-1:0] later_cross;
    logic signed [CrossWidth-1:0] earlier_cross;

    assign earlier_power  = node_power[pair_node[c][0]];
    assign earlier_square = node_square[pair_node[c][0]];
    assign later_power    = node_power[pair_node[c][1]];
    assign later_square   = node_square[pair_node[c][1]];

    hm_acq_wide_mult #(
        .AWidth(CrossWidth / 2),
        .BWidth(CrossWidth / 2)
    ) u_later (
        .clk_i(clk_i),
        .a_i  ((CrossWidth / 2)'({1'b0, later_power})),
        .b_i  ((CrossWidth / 2)'({1'b0, earlier_square})),
        .p_o  (later_cross)
    );

    hm_acq_wide_mult #(
        .AWidth(CrossWidth / 2),
        .BWidth(CrossWidth / 2)
    ) u_earlier (
        .clk_i(clk_i),
        .a_i  ((CrossWidth / 2)'({1'b0, earlier_power})),
        .b_i  ((CrossWidth / 2)'({1'b0, later_square})),
        .p_o  (earlier_cross)
    );

    assign beats[c] = later_cross > earlier_cross;
  end

  hm_valid_delay #(
      .Width(1),
      .Depth(CompareLatency)
  ) u_issue_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (issue_valid && !clear_i),
      .q_o   (arrive_valid)
  );

  hm_delay #(
      .Width(IssueWidth),
      .Depth(CompareLatency)
  ) u_issue_index (
      .clk_i(clk_i),
      .d_i  (issue_index),
      .q_o  (arrive_index)
  );

  always_ff @(posedge clk_i) begin
    if (arrive_valid) begin
      beats_q[2*arrive_index]   <= beats[0];
      beats_q[2*arrive_index+1] <= beats[1];
    end
  end

  // Walk the lanes in order against whichever node is the best at that point
  always_comb begin
    winner = have_best_q ? NodeBest : 3'd0;
    if (have_best_q && beats_q[0]) begin
      winner = 3'd0;
    end
    if ((winner == NodeBest && beats_q[1]) || (winner == 3'd0 && beats_q[4])) begin
      winner = 3'd1;
    end
    if ((winner == NodeBest && beats_q[2]) || (winner == 3'd0 && beats_q[5]) ||
        (winner == 3'd1 && beats_q[7])) begin
      winner = 3'd2;
    end
    if ((winner == NodeBest && beats_q[3]) || (winner == 3'd0 && beats_q[6]) ||
        (winner == 3'd1 && beats_q[8]) || (winner == 3'd2 && beats_q[9])) begin
      winner = 3'd3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CmpIdle;
      step_q          <= '0;
      compare_pass_q  <= '0;
      compare_final_q <= 1'b0;
      have_best_q     <= 1'b0;
      done_q          <= 1'b0;
    end else if (clear_i) begin
      state_q         <= CmpIdle;
      step_q          <= '0;
      compare_pass_q  <= '0;
      compare_final_q <= 1'b0;
      have_best_q     <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        CmpIdle: begin
          if (frame_ready_q) begin
            state_q         <= CmpRun;
            step_q          <= StepWidth'(1);
            compare_pass_q  <= PassWidth'(frame_count_q - 1'b1);
            compare_final_q <= frame_count_q == passes_i;
          end
        end
        CmpRun: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(DecideStep)) begin
            have_best_q <= 1'b1;
            state_q     <= compare_final_q ? CmpDivide : CmpIdle;
          end
        end
        CmpDivide: begin
          state_q <= CmpWait;
        end
        CmpWait: begin
          if (metric_done) begin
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

  // Keep the best
  assign decide = state_q == CmpRun && step_q == StepWidth'(DecideStep);

  always_ff @(posedge clk_i) begin
    if (decide && winner != NodeBest) begin
      best_power_q  <= frame_best_q[winner[LaneWidth-1:0]].power;
      best_square_q <= frame_square_q[winner[LaneWidth-1:0]];
      best_bin_q    <= frame_best_q[winner[LaneWidth-1:0]].bin;
      best_pass_q   <= compare_pass_q;
      best_lane_q   <= winner[LaneWidth-1:0];
    end
  end

  // Peak metric, one division per decision
  hm_acq_metric #(
      .PowerWidth (PowerWidth),
      .MetricWidth(HmMetricWidth)
  ) u_metric (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (state_q == CmpDivide),
      .power_i (best_power_q),
      .square_i(best_square_q),
      .done_o  (metric_done),
      .metric_o(metric_value)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == CmpWait && metric_done) begin
      metric_q <= metric_value;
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
  logic norm_ready;
  assign checks_off = !rst_ni || $time == 0;
  assign norm_ready = norm_valid_i[frame_pass];

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // The norms of a pass are ready two clocks before its frame ends, in time for the squares
  a_norm_ready :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) frame_last |-> $past(
      norm_ready, 2
  ));
  // A frame ends only while the comparator is idle
  a_compare_in_time :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) frame_ready_q |->
      state_q == CmpIdle);
  a_frames_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) frame_last |->
      frame_count_q < passes_i);
  // Every comparison of a pass arrives before the select chain reads it
  a_arrive_in_time :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i) arrive_valid |->
      state_q == CmpRun && step_q < StepWidth'(DecideStep));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
