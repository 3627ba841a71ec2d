// Twiddle lookup for the hypothesis engine

module hm_acq_twiddle #(
    localparam int unsigned IndexWidth = 10,
    localparam int unsigned CoefWidth  = 16
) (
    input  logic                         clk_i,
    input  logic        [IndexWidth-1:0] index_i,
    output logic signed [ CoefWidth-1:0] re_o,
    output logic signed [ CoefWidth-1:0] sum_o,
    output logic signed [ CoefWidth-1:0] diff_o
);

  localparam int unsigned RomIndexWidth = 9;
  localparam int unsigned RomValueWidth = 15;
  localparam int unsigned RestWidth = IndexWidth - 1;
  localparam logic [RestWidth-1:0] OctantEnd = RestWidth'(1 << (IndexWidth - 2));
  localparam logic [RestWidth:0] QuarterTurn = (RestWidth + 1)'(1 << (IndexWidth - 1));

  logic [RestWidth-1:0] rest;
  logic [RestWidth-1:0] mirrored;
  logic [RomIndexWidth-1:0] rom_index;
  logic [RomValueWidth-1:0] rom_cos;
  logic [RomValueWidth-1:0] rom_sin;
  logic [RomValueWidth-1:0] cos_q;
  logic [RomValueWidth-1:0] sin_q;
  logic swap_q;
  logic second_quadrant_q;
  logic signed [CoefWidth-1:0] cos_part;
  logic signed [CoefWidth-1:0] sin_part;
  logic signed [CoefWidth-1:0] im;

  // Fold the index into the first octant
  assign rest = index_i[RestWidth-1:0];
  assign mirrored = RestWidth'(QuarterTurn - {1'b0, rest});
  assign rom_index = (rest <= OctantEnd) ? RomIndexWidth'(rest) : RomIndexWidth'(mirrored);

  hm_twiddle_rom u_rom (
      .index_i(rom_index),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  // Read one entry per clock
  always_ff @(posedge clk_i) begin
    cos_q             <= rom_cos;
    sin_q             <= rom_sin;
    swap_q            <= (rest > OctantEnd);
    second_quadrant_q <= index_i[IndexWidth-1];
  end

  // Unfold to exp(-j 2 pi i / 2048) over the half circle
  assign cos_part = swap_q ? CoefWidth'(sin_q) : CoefWidth'(cos_q);
  assign sin_part = swap_q ? CoefWidth'(cos_q) : CoefWidth'(sin_q);
  assign re_o = second_quadrant_q ? -sin_part : cos_part;
  assign im = second_quadrant_q ? -cos_part : -sin_part;

  // Form the operands of the three-multiplier product. Both fit the
  // coefficient width, because |cos| + |sin| of a rounded entry is at most
  // 23170.
  assign sum_o = re_o + im;
  assign diff_o = im - re_o;

endmodule
