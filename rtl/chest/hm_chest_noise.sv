// Noise energy and variance code

module hm_chest_noise
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build        = HmBuildLarge,
    parameter  int unsigned SumPartWidth = HmChanWidth + 2,
    localparam int unsigned NumAntennas  = Build.num_antennas,
    localparam int unsigned AntIdxWidth  = hm_clog2(NumAntennas),
    localparam int unsigned ScaleWidth   = 28
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     abort_i,
    input  logic                                     diff_valid_i,
    input  logic                                     diff_occupied_i,
    input  logic [NumAntennas-1:0][SumPartWidth-1:0] diff_re_i,
    input  logic [NumAntennas-1:0][SumPartWidth-1:0] diff_im_i,
    input  logic                                     scale_issue_i,
    input  logic [AntIdxWidth-1:0]                   scale_antenna_i,
    input  logic [ ScaleWidth-1:0]                   scale_i,
    output logic                                     last_coded_o,
    output logic [NumAntennas-1:0][HmNoiseWidth-1:0] noise_o
);

  localparam int unsigned SquareWidth = 2 * SumPartWidth;
  localparam int unsigned EnergyWidth = 47;
  localparam int unsigned ScaledWidth = EnergyWidth + 1 + ScaleWidth + 1;
  localparam int unsigned VarianceWidth = ScaledWidth - ScaleWidth;
  localparam int unsigned MantissaWidth = 11;
  localparam int unsigned NoiseExpWidth = HmNoiseWidth - MantissaWidth;
  localparam int unsigned LeadWidth = hm_clog2(VarianceWidth);
  localparam int unsigned MultLatency = 2;
  localparam logic [NoiseExpWidth-1:0] NoiseExpMax = '1;
  localparam logic [MantissaWidth-1:0] MantissaMax = '1;

  // Square the differences
  logic [SquareWidth-1:0] square_re[NumAntennas];
  logic [SquareWidth-1:0] square_im[NumAntennas];
  logic [EnergyWidth-1:0] energy_q[NumAntennas];
  logic [MultLatency:0] square_chain_q;
  logic [MultLatency-1:0] occupied_q;
  logic square_valid;
  logic square_first;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_square
    hm_mult #(
        .AWidth(SumPartWidth),
        .BWidth(SumPartWidth)
    ) u_square_re (
        .clk_i(clk_i),
        .a_i  (diff_re_i[a]),
        .b_i  (diff_re_i[a]),
        .p_o  (square_re[a])
    );

    hm_mult #(
        .AWidth(SumPartWidth),
        .BWidth(SumPartWidth)
    ) u_square_im (
        .clk_i(clk_i),
        .a_i  (diff_im_i[a]),
        .b_i  (diff_im_i[a]),
        .p_o  (square_im[a])
    );
  end

  // Follow the squares, cleared by an abort like the pass pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_chain_q <= '0;
    end else if (abort_i) begin
      square_chain_q <= '0;
    end else begin
      square_chain_q <= {square_chain_q[MultLatency-1:0], diff_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    occupied_q <= {occupied_q[MultLatency-2:0], diff_occupied_i};
  end

  assign square_valid = square_chain_q[MultLatency-1];
  assign square_first = square_valid && !square_chain_q[MultLatency];

  // Sum the energy of each antenna over the pass
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      if (square_first) begin
        energy_q[a] <= '0;
      end
      if (square_valid && occupied_q[MultLatency-1]) begin
        energy_q[a] <= (square_first ? '0 : energy_q[a]) + EnergyWidth'(square_re[a]) +
            EnergyWidth'(square_im[a]);
      end
    end
  end

  // Scale one antenna per clock
  logic signed [ScaledWidth-1:0] scaled_energy;
  logic [MultLatency-1:0] scale_valid_q;
  logic [AntIdxWidth-1:0] scale_antenna_q[MultLatency];
  logic [VarianceWidth-1:0] variance;
  logic [LeadWidth-1:0] lead;
  logic lead_valid_q;
  logic [AntIdxWidth-1:0] lead_antenna_q;
  logic [VarianceWidth-1:0] variance_q;
  logic [LeadWidth-1:0] lead_q;

  hm_mult #(
      .AWidth(EnergyWidth + 1),
      .BWidth(ScaleWidth + 1)
  ) u_noise_mult (
      .clk_i(clk_i),
      .a_i  ({1'b0, energy_q[scale_antenna_i]}),
      .b_i  ({1'b0, scale_i}),
      .p_o  (scaled_energy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= '0;
      lead_valid_q  <= 1'b0;
    end else begin
      scale_valid_q <= {scale_valid_q[MultLatency-2:0], scale_issue_i && !abort_i};
      lead_valid_q  <= scale_valid_q[MultLatency-1] && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    scale_antenna_q[0] <= scale_antenna_i;
    scale_antenna_q[1] <= scale_antenna_q[0];
  end

  // Find the leading one of the variance
  assign variance = VarianceWidth'(scaled_energy >>> ScaleWidth);

  always_comb begin
    lead = '0;
    for (int unsigned i = MantissaWidth; i < VarianceWidth; i++) begin
      if (variance[i]) begin
        lead = LeadWidth'(i - MantissaWidth + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lead_antenna_q <= scale_antenna_q[MultLatency-1];
    variance_q <= variance;
    lead_q <= lead;
  end

  // Pack mantissa and exponent
  always_ff @(posedge clk_i) begin
    if (lead_valid_q) begin
      if (32'(lead_q) > 32'(NoiseExpMax)) begin
        noise_o[lead_antenna_q] <= {NoiseExpMax, MantissaMax};
      end else begin
        noise_o[lead_antenna_q] <= {NoiseExpWidth'(lead_q), MantissaWidth'(variance_q >> lead_q)};
      end
    end
  end

  assign last_coded_o = lead_valid_q && (lead_antenna_q == AntIdxWidth'(NumAntennas - 1));

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Scaling never overlaps the energy sums
  a_scale_after_sums :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
                   scale_issue_i |-> !square_valid);
  a_antenna_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
                   scale_issue_i |-> 32'(scale_antenna_i) < NumAntennas);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
