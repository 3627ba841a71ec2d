// Window energy and norm of every hypothesis lane

module hm_acq_norm
  import hm_pkg::*;
  import hm_acq_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         tag_t       = hm_acq_tag_t,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned Lanes       = HmAcqLanes,
    localparam int unsigned MaxPasses   = HmAcqMaxPasses,
    localparam int unsigned NormWidth   = HmAcqNormWidth,
    localparam int unsigned LagWidth    = HmBinWidth
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  logic [HmFftLog2Width-1:0]                           fft_log2_i,
    input  logic [      LagWidth-1:0]                           last_lag_i,
    input  tag_t                                                right_tag_i,
    input  logic [   VectorWidth-1:0]                           right_vector_i,
    input  logic [   VectorWidth-1:0]                           left_vector_i,
    output logic [     MaxPasses-1:0][Lanes-1:0][NormWidth-1:0] norm_o,
    output logic [     MaxPasses-1:0]                           norm_valid_o
);

  localparam int unsigned PassWidth = HmAcqPassWidth;
  localparam int unsigned PreloadDepth = HmAcqPreloadDepth;
  localparam int unsigned SquareWidth = 2 * HmCaptureWidth;
  localparam int unsigned EnergyWidth = SquareWidth + 2;
  localparam int unsigned AccWidth = 34;
  localparam int unsigned NormShift = 6;
  localparam int unsigned EnergyLatency = 3;
  localparam logic [AccWidth-1:0] NormMax = AccWidth'(2 ** NormWidth - 1);

  logic [EnergyWidth-1:0] right_energy;
  logic [EnergyWidth-1:0] left_energy;
  logic [EnergyWidth-1:0] right_energy_q;
  logic [EnergyWidth-1:0] left_energy_q;
  tag_t energy_tag;
  logic [$bits(tag_t)-2:0] energy_tag_rest;
  tag_t energy_tag_q;
  logic energy_valid;
  logic [EnergyWidth-1:0] preload_energy_q[PreloadDepth];
  logic [EnergyWidth-1:0] right_last_q[PreloadDepth];
  logic [EnergyWidth-1:0] left_last_q[PreloadDepth];
  logic [AccWidth-1:0] acc_q;
  logic finish_q;
  logic finish_norm_q;
  logic [PassWidth-1:0] finish_pass_q;
  logic [PassWidth-1:0] norm_pass_q;
  logic [AccWidth-1:0] lane_energy_q[Lanes];
  logic [MaxPasses-1:0][Lanes-1:0][NormWidth-1:0] norm_q;
  logic [MaxPasses-1:0] norm_valid_q;

  function automatic logic [AccWidth-1:0] saturate_norm(input logic [AccWidth-1:0] value);
    return (value > NormMax) ? NormMax : value;
  endfunction

  // Energy of every new vector
  hm_acq_energy #(
      .Build(Build)
  ) u_right_energy (
      .clk_i   (clk_i),
      .vector_i(right_vector_i),
      .energy_o(right_energy)
  );

  hm_acq_energy #(
      .Build(Build)
  ) u_left_energy (
      .clk_i   (clk_i),
      .vector_i(left_vector_i),
      .energy_o(left_energy)
  );

  hm_delay #(
      .Width($bits(tag_t) - 1),
      .Depth(EnergyLatency)
  ) u_energy_tag (
      .clk_i(clk_i),
      .d_i  (right_tag_i[$bits(tag_t)-2:0]),
      .q_o  (energy_tag_rest)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(EnergyLatency)
  ) u_energy_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (right_tag_i.valid && !clear_i),
      .q_o   (energy_valid)
  );

  assign energy_tag = tag_t'({energy_valid, energy_tag_rest});

  always_ff @(posedge clk_i) begin
    right_energy_q <= right_energy;
    left_energy_q  <= left_energy;
    energy_tag_q   <= energy_tag;
  end

  // Accumulate the energy of every vector a pass touches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= !clear_i && energy_tag_q.valid && !energy_tag_q.preload &&
          energy_tag_q.lag == last_lag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (energy_tag_q.valid && energy_tag_q.preload) begin
      preload_energy_q[energy_tag_q.slot] <= right_energy_q;
    end
    if (energy_tag_q.valid && !energy_tag_q.preload) begin
      if (energy_tag_q.lag == '0) begin
        acc_q <= AccWidth'(preload_energy_q[0]) + AccWidth'(preload_energy_q[1]) +
            AccWidth'(preload_energy_q[2]) + AccWidth'(right_energy_q) + AccWidth'(left_energy_q);
      end else begin
        acc_q <= acc_q + AccWidth'(right_energy_q) + AccWidth'(left_energy_q);
      end
      if (energy_tag_q.lag >= LagWidth'(1) && energy_tag_q.lag <= LagWidth'(PreloadDepth)) begin
        preload_energy_q[energy_tag_q.lag-1] <= right_energy_q;
      end
      if (energy_tag_q.lag == last_lag_i - LagWidth'(2)) begin
        right_last_q[0] <= right_energy_q;
        left_last_q[2]  <= left_energy_q;
      end
      if (energy_tag_q.lag == last_lag_i - LagWidth'(1)) begin
        right_last_q[1] <= right_energy_q;
        left_last_q[1]  <= left_energy_q;
      end
      if (energy_tag_q.lag == last_lag_i) begin
        right_last_q[2] <= right_energy_q;
        left_last_q[0]  <= left_energy_q;
        finish_pass_q   <= energy_tag_q.pass;
      end
    end
  end

  // Window energy of each lane, then its norm
  always_ff @(posedge clk_i) begin
    if (finish_q) begin
      lane_energy_q[0] <= acc_q - AccWidth'(right_last_q[0]) - AccWidth'(right_last_q[1]) -
          AccWidth'(right_last_q[2]);
      lane_energy_q[1] <= acc_q - AccWidth'(left_last_q[0]) - AccWidth'(right_last_q[1]) -
          AccWidth'(right_last_q[2]);
      lane_energy_q[2] <= acc_q - AccWidth'(left_last_q[0]) - AccWidth'(left_last_q[1]) -
          AccWidth'(right_last_q[2]);
      lane_energy_q[3] <= acc_q - AccWidth'(left_last_q[0]) - AccWidth'(left_last_q[1]) -
          AccWidth'(left_last_q[2]);
      norm_pass_q <= finish_pass_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_norm_q <= 1'b0;
      norm_valid_q  <= '0;
    end else if (clear_i) begin
      finish_norm_q <= 1'b0;
      norm_valid_q  <= '0;
    end else begin
      finish_norm_q <= finish_q;
      if (finish_norm_q) begin
        norm_valid_q[norm_pass_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_norm_q) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        norm_q[norm_pass_q][i] <=
            NormWidth'(saturate_norm(lane_energy_q[i] >> (5'(fft_log2_i) + 5'(NormShift))));
      end
    end
  end

  assign norm_o       = norm_q;
  assign norm_valid_o = norm_valid_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // A pass ends once per pass slot
  a_norm_once :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i)
      finish_norm_q |-> !norm_valid_q[norm_pass_q]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
