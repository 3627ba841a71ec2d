// Coherence check of the channel estimate

module hm_chest_check
  import hm_pkg::*;
#(
    parameter int unsigned SumWidth = 50
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             abort_i,
    input  logic signed [      SumWidth-1:0] corr_re_i,
    input  logic signed [      SumWidth-1:0] corr_im_i,
    input  logic signed [      SumWidth-1:0] energy_i,
    input  logic        [HmBurstIdWidth-1:0] burst_i,
    output logic                             fail_o,
    output logic        [HmBurstIdWidth-1:0] burst_o
);

  localparam int unsigned BoundWidth = SumWidth + 3;

  logic [2:0] valid_q;
  logic [SumWidth-1:0] mag_re_q;
  logic [SumWidth-1:0] mag_im_q;
  logic [SumWidth-1:0] energy_q;
  logic [BoundWidth-1:0] bound_q;
  logic [HmBurstIdWidth-1:0] burst_q;

  // Step the valid bits, an abort drops the check in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      fail_o  <= 1'b0;
    end else if (abort_i) begin
      valid_q <= '0;
      fail_o  <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], start_i};
      fail_o  <= valid_q[1] && (bound_q < BoundWidth'(energy_q));
    end
  end

  // Take the magnitudes of both parts
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mag_re_q <= corr_re_i[SumWidth-1] ? SumWidth'(-corr_re_i) : SumWidth'(corr_re_i);
      mag_im_q <= corr_im_i[SumWidth-1] ? SumWidth'(-corr_im_i) : SumWidth'(corr_im_i);
      energy_q <= SumWidth'(energy_i);
      burst_q  <= burst_i;
    end
  end

  // Form 4 |C| by 4 max + 2 min, which lies between 4 |C| and 4.48 |C|
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      if (mag_re_q > mag_im_q) begin
        bound_q <= (BoundWidth'(mag_re_q) << 2) + (BoundWidth'(mag_im_q) << 1);
      end else begin
        bound_q <= (BoundWidth'(mag_im_q) << 2) + (BoundWidth'(mag_re_q) << 1);
      end
    end
    if (valid_q[1]) begin
      burst_o <= burst_q;
    end
  end

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // One check at a time
  a_one_check :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> valid_q == '0);
  // The energy sum is never negative
  a_energy_positive :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> !energy_i[SumWidth-1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
