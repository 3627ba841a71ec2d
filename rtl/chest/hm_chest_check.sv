// Rotation check of the fine estimate

module hm_chest_check
  import hm_pkg::*;
#(
    localparam int unsigned AngleWidth = 32
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic signed [    AngleWidth-1:0] angle_i,
    input  logic        [     HmCpWidth-1:0] cp_len_i,
    input  logic        [HmFftLog2Width-1:0] fft_log2_i,
    input  logic        [HmBurstIdWidth-1:0] burst_i,
    output logic                             fail_o,
    output logic        [HmBurstIdWidth-1:0] burst_o
);

  localparam int unsigned ShiftWidth = $clog2(AngleWidth);

  logic valid_q;
  logic signed [AngleWidth-1:0] angle_q;
  logic signed [AngleWidth-1:0] limit_q;
  logic [HmBurstIdWidth-1:0] burst_q;
  logic [ShiftWidth-1:0] shift;

  // The limit is half the rotation 2 pi CP / N that a fine estimate off by one subcarrier
  // leaves, so it is CP / (2 N) turn, or cp_len << (31 - fft_log2) in units of 2^-32 turn.
  assign shift = ShiftWidth'(AngleWidth - 1) - ShiftWidth'(fft_log2_i);

  // Register the angle and its limit
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      angle_q <= angle_i;
      limit_q <= AngleWidth'(cp_len_i) << shift;
      burst_q <= burst_i;
    end
    if (valid_q) begin
      burst_o <= burst_q;
    end
  end

  // Compare in the next clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      fail_o  <= 1'b0;
    end else begin
      valid_q <= start_i;
      fail_o  <= valid_q && ((angle_q > limit_q) || (angle_q < -limit_q));
    end
  end

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // A legal prefix keeps the limit within an eighth of a turn
  a_limit_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      valid_q |-> (limit_q > 0) && (limit_q <= (AngleWidth'(1) <<< (AngleWidth - 3))));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
