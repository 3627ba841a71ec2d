// Energy of one captured sample vector

module hm_acq_energy
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned EnergyWidth = 2 * HmCaptureWidth + 2
) (
    input  logic                   clk_i,
    input  logic [VectorWidth-1:0] vector_i,
    output logic [EnergyWidth-1:0] energy_o
);

  localparam int unsigned Components = 2 * NumAntennas;
  localparam int unsigned SquareWidth = 2 * HmCaptureWidth;

  logic signed [SquareWidth-1:0] square[Components];
  logic [EnergyWidth-1:0] sum;
  logic [EnergyWidth-1:0] energy_q;

  // Square every component
  for (genvar c = 0; c < Components; c++) begin : g_square
    logic signed [HmCaptureWidth-1:0] component;

    assign component = vector_i[c*HmCaptureWidth+:HmCaptureWidth];

    hm_mult #(
        .AWidth(HmCaptureWidth),
        .BWidth(HmCaptureWidth)
    ) u_square (
        .clk_i(clk_i),
        .a_i  (component),
        .b_i  (component),
        .p_o  (square[c])
    );
  end

  // Sum the squares
  always_comb begin
    sum = '0;
    for (int unsigned c = 0; c < Components; c++) begin
      sum = sum + EnergyWidth'(unsigned'(square[c]));
    end
  end

  always_ff @(posedge clk_i) begin
    energy_q <= sum;
  end

  assign energy_o = energy_q;

endmodule
