// FFT twiddle lookup

module hm_fft_twiddle #(
    localparam int unsigned IndexWidth   = hm_pkg::HmMaxFftLog2,
    localparam int unsigned TwiddleWidth = 16
) (
    input  logic                           clk_i,
    input  logic        [  IndexWidth-1:0] index_i,
    output logic signed [TwiddleWidth-1:0] re_o,
    output logic signed [TwiddleWidth-1:0] im_o
);

  localparam int unsigned RomIndexWidth = 9;
  localparam int unsigned RomValueWidth = 15;
  localparam int unsigned RestWidth = IndexWidth - 2;
  localparam logic [RestWidth-1:0] OctantEnd = RestWidth'(1 << (IndexWidth - 3));
  localparam logic [RestWidth:0] QuarterTurn = (RestWidth + 1)'(1 << (IndexWidth - 2));

  typedef enum logic [1:0] {
    QuadrantFirst  = 2'd0,
    QuadrantSecond = 2'd1,
    QuadrantThird  = 2'd2,
    QuadrantFourth = 2'd3
  } quadrant_e;

  logic [RestWidth-1:0] rest;
  logic [RestWidth-1:0] mirrored;
  logic [RomIndexWidth-1:0] rom_index;
  logic [RomValueWidth-1:0] rom_cos;
  logic [RomValueWidth-1:0] rom_sin;
  logic [RomValueWidth-1:0] cos_q;
  logic [RomValueWidth-1:0] sin_q;
  logic swap_q;
  quadrant_e quadrant_q;
  logic signed [TwiddleWidth-1:0] cos_part;
  logic signed [TwiddleWidth-1:0] sin_part;
  logic signed [TwiddleWidth-1:0] re_q;
  logic signed [TwiddleWidth-1:0] im_q;

  // Fold the index into the first octant
  assign rest = index_i[RestWidth-1:0];
  assign mirrored = RestWidth'(QuarterTurn - {1'b0, rest});
  assign rom_index = (rest <= OctantEnd) ? RomIndexWidth'(rest) : RomIndexWidth'(mirrored);

  hm_twiddle_rom u_rom (
      .index_i(rom_index),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  // Register the table values
  always_ff @(posedge clk_i) begin
    cos_q      <= rom_cos;
    sin_q      <= rom_sin;
    swap_q     <= (rest > OctantEnd);
    quadrant_q <= quadrant_e'(index_i[IndexWidth-1-:2]);
  end

  // Unfold to the full circle
  assign cos_part = swap_q ? TwiddleWidth'(sin_q) : TwiddleWidth'(cos_q);
  assign sin_part = swap_q ? TwiddleWidth'(cos_q) : TwiddleWidth'(sin_q);

  always_ff @(posedge clk_i) begin
    unique case (quadrant_q)
      QuadrantFirst: begin
        re_q <= cos_part;
        im_q <= -sin_part;
      end
      QuadrantSecond: begin
        re_q <= -sin_part;
        im_q <= -cos_part;
      end
      QuadrantThird: begin
        re_q <= -cos_part;
        im_q <= sin_part;
      end
      default: begin
        re_q <= sin_part;
        im_q <= cos_part;
      end
    endcase
  end

  assign re_o = re_q;
  assign im_o = im_q;

`ifndef SYNTHESIS
  // Folded index stays inside the table
  a_rom_index_range :
  assert property (@(posedge clk_i) !$isunknown(index_i) |-> rom_index <= 9'd256);
`endif

endmodule
