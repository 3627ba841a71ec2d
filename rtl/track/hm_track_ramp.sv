// Predicted ramp removal of the pilot pairs

module hm_track_ramp
  import hm_pkg::*;
  import hm_track_pkg::*;
#(
    parameter type beat_t = hm_track_beat_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 beat_valid_i,
    input  beat_t                                beat_i,
    input  logic signed [ HmTrackSlopeWidth-1:0] slope_i,
    output logic                                 ramp_valid_o,
    output beat_t                                ramp_beat_o,
    output logic                                 turned_valid_o,
    output logic                                 turned_first_o,
    output logic                                 turned_last_o,
    output logic                                 turned_bank_o,
    output logic                                 turned_negative_o,
    output logic signed [HmTrackTurnedWidth-1:0] turned_re_o,
    output logic signed [HmTrackTurnedWidth-1:0] turned_im_o
);

  localparam int unsigned CenterWidth = HmTrackCenterWidth;
  localparam int unsigned ProductWidth = HmTrackSlopeWidth + CenterWidth;
  localparam int unsigned TurnWidth = 11;
  localparam int unsigned TurnShift = 8;
  localparam int unsigned AngleShift = 3;
  localparam int unsigned RomIndexWidth = 9;
  localparam int unsigned RomValueWidth = 15;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned CoefShift = 14;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned CmultLatency = 4;
  localparam logic [RomIndexWidth-1:0] OctantEnd = RomIndexWidth'(256);
  localparam logic [RomIndexWidth:0] QuarterTurn = (RomIndexWidth + 1)'(512);

  typedef struct packed {
    logic first;
    logic last;
    logic bank;
    logic negative;
  } flags_t;

  // Take the beat while the frame's slope is in place
  logic  start_valid_q;
  beat_t start_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    start_beat_q <= beat_i;
  end

  // Multiply the slope by the pair centre
  logic signed [ProductWidth-1:0] product;
  logic product_valid;
  beat_t product_beat;

  hm_mult #(
      .AWidth(HmTrackSlopeWidth),
      .BWidth(CenterWidth)
  ) u_product (
      .clk_i(clk_i),
      .a_i  (slope_i),
      .b_i  (start_beat_q.center),
      .p_o  (product)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_product_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (start_valid_q),
      .q_o   (product_valid)
  );

  hm_delay #(
      .Width($bits(beat_t)),
      .Depth(MultLatency)
  ) u_product_beat (
      .clk_i(clk_i),
      .d_i  (start_beat_q),
      .q_o  (product_beat)
  );

  // Round the ramp to the table index and to the fit's angle
  logic [TurnWidth-1:0] turn;
  logic [HmTrackRampWidth-1:0] angle;
  logic [RomIndexWidth-1:0] rest;
  logic [RomIndexWidth-1:0] mirrored;
  logic ramp_valid_q;
  beat_t ramp_beat_q;
  logic [RomIndexWidth-1:0] rom_index_q;
  logic swap_q;
  logic [1:0] quadrant_q;

  assign turn = TurnWidth'((product + ProductWidth'(1 << (TurnShift - 1))) >>> TurnShift);
  assign angle = HmTrackRampWidth'((product + ProductWidth'(1 << (AngleShift - 1))) >>> AngleShift);
  assign rest = turn[RomIndexWidth-1:0];
  assign mirrored = RomIndexWidth'(QuarterTurn - {1'b0, rest});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_valid_q <= 1'b0;
    end else begin
      ramp_valid_q <= product_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    ramp_beat_q      <= product_beat;
    ramp_beat_q.ramp <= angle;
    rom_index_q      <= (rest <= OctantEnd) ? rest : mirrored;
    swap_q           <= rest > OctantEnd;
    quadrant_q       <= turn[TurnWidth-1-:2];
  end

  // Look up the twiddle
  logic [RomValueWidth-1:0] rom_cos;
  logic [RomValueWidth-1:0] rom_sin;
  logic [RomValueWidth-1:0] cos_q;
  logic [RomValueWidth-1:0] sin_q;
  logic swap_late_q;
  logic [1:0] quadrant_late_q;
  logic table_valid_q;
  hm_track_part_t table_delta_q;
  flags_t table_flags_q;

  hm_twiddle_rom u_rom (
      .index_i(rom_index_q),
      .cos_o  (rom_cos),
      .sin_o  (rom_sin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
    end else begin
      table_valid_q <= ramp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cos_q <= rom_cos;
    sin_q <= rom_sin;
    swap_late_q <= swap_q;
    quadrant_late_q <= quadrant_q;
    table_delta_q <= ramp_beat_q.delta;
    table_flags_q <= '{
        first: ramp_beat_q.first,
        last: ramp_beat_q.last,
        bank: ramp_beat_q.bank,
        negative: ramp_beat_q.negative
    };
  end

  // Unfold to exp(-j 2 pi m / 2048) over the whole turn
  logic signed [CoefWidth-1:0] octant_cos;
  logic signed [CoefWidth-1:0] octant_sin;
  logic signed [CoefWidth-1:0] twiddle_re;
  logic signed [CoefWidth-1:0] twiddle_im;

  assign octant_cos = swap_late_q ? CoefWidth'(sin_q) : CoefWidth'(cos_q);
  assign octant_sin = swap_late_q ? CoefWidth'(cos_q) : CoefWidth'(sin_q);

  always_comb begin
    unique case (quadrant_late_q)
      2'd0: begin
        twiddle_re = octant_cos;
        twiddle_im = -octant_sin;
      end
      2'd1: begin
        twiddle_re = -octant_sin;
        twiddle_im = -octant_cos;
      end
      2'd2: begin
        twiddle_re = -octant_cos;
        twiddle_im = octant_sin;
      end
      default: begin
        twiddle_re = octant_sin;
        twiddle_im = octant_cos;
      end
    endcase
  end

  // Turn the pair difference back
  hm_cmult #(
      .AWidth   (HmTrackPartWidth),
      .BWidth   (CoefWidth),
      .OutWidth (HmTrackTurnedWidth),
      .Shift    (CoefShift),
      .Conjugate(1'b0)
  ) u_turn (
      .clk_i (clk_i),
      .a_re_i(table_delta_q.re),
      .a_im_i(table_delta_q.im),
      .b_re_i(twiddle_re),
      .b_im_i(twiddle_im),
      .p_re_o(turned_re_o),
      .p_im_o(turned_im_o)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(CmultLatency)
  ) u_turned_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (table_valid_q),
      .q_o   (turned_valid_o)
  );

  hm_delay #(
      .Width($bits(flags_t)),
      .Depth(CmultLatency)
  ) u_turned_flags (
      .clk_i(clk_i),
      .d_i  (table_flags_q),
      .q_o  ({turned_first_o, turned_last_o, turned_bank_o, turned_negative_o})
  );

  assign ramp_valid_o = ramp_valid_q;
  assign ramp_beat_o  = ramp_beat_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // The frame's slope is known when its first beat reaches the multiplier
  a_slope_known :
  assert property (@(posedge clk_i) disable iff (checks_off) start_valid_q |-> !$isunknown(
      slope_i
  ));

  // The slope holds for the rest of a frame
  a_slope_steady :
  assert property (@(posedge clk_i) disable iff (checks_off)
      start_valid_q && !start_beat_q.first |-> $stable(
      slope_i
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
