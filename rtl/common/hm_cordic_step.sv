// CORDIC micro-rotation terms

module hm_cordic_step #(
    parameter  int unsigned Width      = 24,
    localparam int unsigned IndexWidth = 5,
    localparam int unsigned AngleWidth = 32
) (
    input  logic                         rotate_i,
    input  logic        [IndexWidth-1:0] index_i,
    input  logic signed [     Width-1:0] x_i,
    input  logic signed [     Width-1:0] y_i,
    input  logic signed [AngleWidth-1:0] z_i,
    output logic signed [     Width-1:0] x_step_o,
    output logic signed [     Width-1:0] y_step_o,
    output logic signed [AngleWidth-1:0] z_step_o
);

  localparam int unsigned MaxStages = 30;

  // Arctangent of 2^-i in 2^-32 turn, round(2^32 * atan(2^-i) / (2 * pi))
  localparam logic [AngleWidth-1:0] AtanTable[MaxStages] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81,
      32'd41,
      32'd20,
      32'd10,
      32'd5,
      32'd3,
      32'd1
  };

  logic up;

  // Turn counterclockwise for a positive angle or a negative y
  assign up = rotate_i ? !z_i[AngleWidth-1] : y_i[Width-1];

  // Shift and negate the terms
  assign x_step_o = up ? -(y_i >>> index_i) : (y_i >>> index_i);
  assign y_step_o = up ? (x_i >>> index_i) : -(x_i >>> index_i);
  assign z_step_o = up ? -AtanTable[index_i] : AtanTable[index_i];

`ifndef SYNTHESIS
  // The table ends at the last stage any caller can ask for
  always_comb begin
    a_index_range : assert (32'(index_i) < MaxStages);
  end
`endif

endmodule
