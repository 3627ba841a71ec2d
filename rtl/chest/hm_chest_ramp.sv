// Window-advance ramp phasor

module hm_chest_ramp #(
    localparam int unsigned TableLog2       = 11,
    localparam int unsigned RotWidth        = 16,
    localparam int unsigned PhasorWidth     = 16,
    localparam int unsigned TurnPhasorWidth = 17,
    localparam int unsigned ShiftWidth      = 3
) (
    input  logic                              clk_i,
    input  logic        [      TableLog2-1:0] position_i,
    input  logic        [     ShiftWidth-1:0] index_shift_i,
    input  logic                              flat_i,
    input  logic signed [       RotWidth-1:0] rot_c_i,
    input  logic signed [       RotWidth-1:0] rot_s_i,
    output logic signed [    PhasorWidth-1:0] ramp_c_o,
    output logic signed [    PhasorWidth-1:0] ramp_s_o,
    output logic signed [TurnPhasorWidth-1:0] turn_c_o,
    output logic signed [TurnPhasorWidth-1:0] turn_s_o
);

  localparam int unsigned RestWidth = TableLog2 - 2;
  localparam int unsigned RomValueWidth = 15;
  localparam int unsigned CmultLatency = 4;
  localparam logic [RestWidth-1:0] OctantEnd = RestWidth'(1 << (TableLog2 - 3));
  localparam logic [RestWidth:0] QuarterTurn = (RestWidth + 1)'(1 << (TableLog2 - 2));

  typedef enum logic [1:0] {
    QuadrantFirst,
    QuadrantSecond,
    QuadrantThird,
    QuadrantFourth
  } quadrant_e;

  logic [TableLog2-1:0] index;
  logic [RestWidth-1:0] rest;
  logic [RestWidth-1:0] mirrored;
  logic [RestWidth-1:0] rom_index;
  logic [RomValueWidth-1:0] rom_cos;
  logic [RomValueWidth-1:0] rom_sin;
  logic signed [PhasorWidth-1:0] octant_c;
  logic signed [PhasorWidth-1:0] octant_s;
  logic signed [PhasorWidth-1:0] ramp_c_q;
  logic signed [PhasorWidth-1:0] ramp_s_q;
  quadrant_e quadrant;

  // Index 2048 k / N of the 4-sample advance, taken modulo the table. The
  // offset of N/2 between position and subcarrier is a multiple of 2048
  // here, so the position serves as k.
  assign index = flat_i ? '0 : position_i << index_shift_i;
  assign quadrant = quadrant_e'(index[TableLog2-1-:2]);
  assign rest = index[RestWidth-1:0];
  assign mirrored = RestWidth'(QuarterTurn - {1'b0, rest});
  assign rom_index = (rest <= OctantEnd) ? rest : mirrored;

  hm_twiddle_rom u_rom (
      .index_i(rom_index),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  // Unfold the octant over the full turn
  always_comb begin
    octant_c = (rest <= OctantEnd) ? PhasorWidth'(rom_cos) : PhasorWidth'(rom_sin);
    octant_s = (rest <= OctantEnd) ? PhasorWidth'(rom_sin) : PhasorWidth'(rom_cos);
  end

  always_ff @(posedge clk_i) begin
    case (quadrant)
      QuadrantFirst: begin
        ramp_c_q <= octant_c;
        ramp_s_q <= octant_s;
      end
      QuadrantSecond: begin
        ramp_c_q <= -octant_s;
        ramp_s_q <= octant_c;
      end
      QuadrantThird: begin
        ramp_c_q <= -octant_c;
        ramp_s_q <= -octant_s;
      end
      default: begin
        ramp_c_q <= octant_s;
        ramp_s_q <= -octant_c;
      end
    endcase
  end

  // Turn the ramp back by the common rotation, P conj(r)
  hm_cmult #(
      .AWidth   (PhasorWidth),
      .BWidth   (RotWidth),
      .OutWidth (TurnPhasorWidth),
      .Shift    (14),
      .Conjugate(1'b1)
  ) u_turn (
      .clk_i (clk_i),
      .a_re_i(ramp_c_q),
      .a_im_i(ramp_s_q),
      .b_re_i(rot_c_i),
      .b_im_i(rot_s_i),
      .p_re_o(turn_c_o),
      .p_im_o(turn_s_o)
  );

  hm_delay #(
      .Width(2 * PhasorWidth),
      .Depth(CmultLatency)
  ) u_ramp_delay (
      .clk_i(clk_i),
      .d_i  ({ramp_c_q, ramp_s_q}),
      .q_o  ({ramp_c_o, ramp_s_o})
  );

endmodule
