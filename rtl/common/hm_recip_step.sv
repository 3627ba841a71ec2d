// Newton step terms of the reciprocal

module hm_recip_step #(
    parameter  int unsigned Width    = 16,
    parameter  int unsigned DxWidth  = 2 * Width + 8,
    parameter  int unsigned XeWidth  = 2 * Width + 14,
    localparam int unsigned EstWidth = Width + 6
) (
    input  logic signed [ DxWidth-1:0] dx_i,
    input  logic signed [ XeWidth-1:0] xe_i,
    output logic        [EstWidth-1:0] correction_o,
    output logic        [EstWidth-1:0] estimate_o
);

  localparam int unsigned GuardBits = 4;
  localparam int unsigned Fraction = Width + GuardBits;
  localparam logic [EstWidth-1:0] Two = EstWidth'(2) << Fraction;

  // Subtract d x from 2, and truncate x (2 - d x), both to the estimate fraction
  assign correction_o = Two - EstWidth'(dx_i >>> Width);
  assign estimate_o   = EstWidth'(xe_i >>> Fraction);

endmodule
