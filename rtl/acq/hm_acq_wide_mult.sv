// Three-stage signed multiplier for wide operands

module hm_acq_wide_mult #(
    parameter  int unsigned AWidth     = 33,
    parameter  int unsigned BWidth     = 33,
    parameter  int unsigned SliceWidth = 11,
    localparam int unsigned PWidth     = AWidth + BWidth
) (
    input  logic                     clk_i,
    input  logic signed [AWidth-1:0] a_i,
    input  logic signed [BWidth-1:0] b_i,
    output logic signed [PWidth-1:0] p_o
);

  localparam int unsigned Slices = (BWidth + SliceWidth - 1) / SliceWidth;
  localparam int unsigned TopWidth = BWidth - (Slices - 1) * SliceWidth;
  localparam int unsigned PartWidth = AWidth + SliceWidth + 1;

  logic signed [AWidth-1:0] a_q;
  logic signed [BWidth-1:0] b_q;
  logic signed [PartWidth-1:0] part_q[Slices];
  logic signed [PWidth-1:0] total;
  logic signed [PWidth-1:0] p_q;

  // Register the operands
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // Multiply by each slice of b. The lower slices are unsigned and the top
  // one carries the sign.
  for (genvar k = 0; k < Slices; k++) begin : g_slice
    logic signed [SliceWidth:0] slice;

    if (k == Slices - 1) begin : g_top
      assign slice = (SliceWidth + 1)'(signed'(b_q[BWidth-1:k*SliceWidth]));
    end else begin : g_lower
      assign slice = {1'b0, b_q[k*SliceWidth+:SliceWidth]};
    end

    always_ff @(posedge clk_i) begin
      part_q[k] <= PartWidth'(a_q) * PartWidth'(slice);
    end
  end

  // Add the shifted partial products
  always_comb begin
    total = '0;
    for (int unsigned k = 0; k < Slices; k++) begin
      total = total + (PWidth'(part_q[k]) <<< (k * SliceWidth));
    end
  end

  always_ff @(posedge clk_i) begin
    p_q <= total;
  end

  assign p_o = p_q;

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (AWidth >= 2 && BWidth >= 2 && SliceWidth >= 2)
    else $fatal(1, "hm_acq_wide_mult: operands need at least two bits");
    assert (TopWidth >= 1 && TopWidth <= SliceWidth)
    else $fatal(1, "hm_acq_wide_mult: slice split out of range");
  end
`endif

endmodule
