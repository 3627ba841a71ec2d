// Leading-zero normalizer

module hm_normalize #(
    parameter  int unsigned Width      = 16,
    parameter  type         T          = logic,
    localparam int unsigned ShiftWidth = hm_pkg::hm_clog2(Width + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  T                      in_user_i,
    input  logic [     Width-1:0] value_i,
    output logic                  out_valid_o,
    output T                      out_user_o,
    output logic [     Width-1:0] norm_o,
    output logic [ShiftWidth-1:0] shift_o
);

  localparam int unsigned Latency = 2;
  localparam int unsigned UserWidth = $bits(T);

  logic [ShiftWidth-1:0] zeros;
  logic [Width-1:0] value_q;
  logic [ShiftWidth-1:0] zeros_q;
  logic [Width-1:0] norm_q;
  logic [ShiftWidth-1:0] shift_q;

  // Count leading zeros, Width for a zero value
  always_comb begin
    zeros = ShiftWidth'(Width);
    for (int unsigned i = 0; i < Width; i++) begin
      if (value_i[i]) begin
        zeros = ShiftWidth'(Width - 1 - i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    value_q <= value_i;
    zeros_q <= zeros;
  end

  // Shift the leading one to the top
  always_ff @(posedge clk_i) begin
    norm_q  <= value_q << zeros_q;
    shift_q <= zeros_q;
  end

  assign norm_o  = norm_q;
  assign shift_o = shift_q;

  // Carry valid and user beside the datapath
  hm_valid_delay #(
      .Width(1),
      .Depth(Latency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (in_valid_i),
      .q_o   (out_valid_o)
  );

  logic [UserWidth-1:0] user_out;

  hm_delay #(
      .Width(UserWidth),
      .Depth(Latency)
  ) u_user_delay (
      .clk_i(clk_i),
      .d_i  (UserWidth'(in_user_i)),
      .q_o  (user_out)
  );

  assign out_user_o = T'(user_out);

`ifndef SYNTHESIS
  // Waive the mixed use of rst_ni, which the checks sample at the clock
  /* verilator lint_off SYNCASYNCNET */

  // Start the checks once reset is seen, because the first clock edge of a
  // simulation can meet the random power-up state
  bit reset_seen;
  bit checks_off;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign checks_off = !rst_ni || !reset_seen;

  // Check the parameters
  initial begin
    assert (Width >= 2)
    else $fatal(1, "hm_normalize: Width must be at least 2");
  end

  // verilog_format: off
  // Check the leading one unless the value was zero
  a_normalized :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o |-> norm_o[Width-1] || (norm_o == '0 && 32'(shift_o) == Width));
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o |-> 32'(shift_o) <= Width);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
