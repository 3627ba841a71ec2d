// Wide vector fit to the CORDIC input

module hm_vector_fit #(
    parameter int unsigned InWidth  = 46,
    parameter int unsigned OutWidth = 18
) (
    input  logic                       clk_i,
    input  logic signed [ InWidth-1:0] re_i,
    input  logic signed [ InWidth-1:0] im_i,
    output logic signed [OutWidth-1:0] re_o,
    output logic signed [OutWidth-1:0] im_o
);

  localparam int unsigned WideWidth = (InWidth > OutWidth) ? InWidth : OutWidth;
  localparam int unsigned ShiftWidth = hm_pkg::hm_clog2(WideWidth);
  localparam int unsigned FitBits = OutWidth - 1;

  logic signed [WideWidth-1:0] re_wide;
  logic signed [WideWidth-1:0] im_wide;
  logic [WideWidth-1:0] magnitude_bits;
  logic [ShiftWidth-1:0] shift;
  logic signed [WideWidth-1:0] re_q;
  logic signed [WideWidth-1:0] im_q;
  logic [ShiftWidth-1:0] shift_q;
  logic signed [OutWidth-1:0] fit_re_q;
  logic signed [OutWidth-1:0] fit_im_q;

  // Find the shift that fits both parts into the output
  assign re_wide = WideWidth'(re_i);
  assign im_wide = WideWidth'(im_i);
  assign magnitude_bits = (re_wide ^ {WideWidth{re_wide[WideWidth-1]}}) |
      (im_wide ^ {WideWidth{im_wide[WideWidth-1]}});

  always_comb begin
    shift = '0;
    for (int unsigned i = FitBits; i < WideWidth; i++) begin
      if (magnitude_bits[i]) begin
        shift = ShiftWidth'(i - FitBits + 1);
      end
    end
  end

  // Shift both parts by it
  always_ff @(posedge clk_i) begin
    re_q <= re_wide;
    im_q <= im_wide;
    shift_q <= shift;
    fit_re_q <= OutWidth'(re_q >>> shift_q);
    fit_im_q <= OutWidth'(im_q >>> shift_q);
  end

  assign re_o = fit_re_q;
  assign im_o = fit_im_q;

endmodule
