// Ingress gain control loop
module hm_ingress_agc
  import hm_pkg::*;
#(
    parameter int unsigned NumAnt     = 4,
    parameter int unsigned PowerWidth = 16,
    parameter int unsigned StepWidth  = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  enable_i,
    input  logic                                  burst_active_i,
    input  logic [PowerWidth-1:0]                 target_i,
    input  logic [ StepWidth-1:0]                 step_i,
    input  logic                                  window_end_i,
    input  logic [    NumAnt-1:0]                 mask_i,
    input  logic [    NumAnt-1:0][PowerWidth-1:0] power_i,
    output logic [HmAgcWidth-1:0]                 gain_o
);
  localparam int unsigned ScaledWidth = PowerWidth + 3;
  localparam int unsigned SumWidth = HmAgcWidth + 2;
  localparam logic [HmAgcWidth-1:0] GainReset = HmAgcWidth'(64);
  localparam logic signed [SumWidth-1:0] GainTop = SumWidth'((1 << HmAgcWidth) - 1);
  localparam int unsigned CoarseChange = 4;

  logic [PowerWidth-1:0] peak;
  logic [ScaledWidth-1:0] peak_x4;
  logic [ScaledWidth-1:0] target_x1;
  logic [ScaledWidth-1:0] target_x3;
  logic [ScaledWidth-1:0] target_x4;
  logic [ScaledWidth-1:0] target_x5;
  logic signed [SumWidth-1:0] coarse_step;
  logic signed [SumWidth-1:0] fine_step;
  logic signed [SumWidth-1:0] step;
  logic signed [SumWidth-1:0] gain_sum;
  logic [HmAgcWidth-1:0] gain_q;

  // Find the strongest antenna in use
  always_comb begin
    peak = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      if (mask_i[a] && power_i[a] > peak) begin
        peak = power_i[a];
      end
    end
  end

  // Compare against the target without a divider
  assign peak_x4 = ScaledWidth'(peak) << 2;
  assign target_x1 = ScaledWidth'(target_i);
  assign target_x3 = (ScaledWidth'(target_i) << 1) + ScaledWidth'(target_i);
  assign target_x4 = ScaledWidth'(target_i) << 2;
  assign target_x5 = target_x4 + ScaledWidth'(target_i);

  // Clamp the table's changes to the largest step allowed
  assign coarse_step = (step_i > StepWidth'(CoarseChange)) ? SumWidth'(CoarseChange) : SumWidth'(step_i);
  assign fine_step = SumWidth'(step_i != '0);

  always_comb begin
    if (ScaledWidth'(peak) >= target_x4) begin
      step = -coarse_step;
    end else if (peak_x4 >= target_x5) begin
      step = -fine_step;
    end else if (peak_x4 < target_x1) begin
      step = coarse_step;
    end else if (peak_x4 < target_x3) begin
      step = fine_step;
    end else begin
      step = '0;
    end
  end

  // Step and saturate the code, and hold it when no antenna gave a clean window
  assign gain_sum = SumWidth'(gain_q) + step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= GainReset;
    end else if (window_end_i && enable_i && !burst_active_i && (mask_i != '0)) begin
      if (gain_sum < 0) begin
        gain_q <= '0;
      end else if (gain_sum > GainTop) begin
        gain_q <= '1;
      end else begin
        gain_q <= HmAgcWidth'(gain_sum);
      end
    end
  end

  assign gain_o = gain_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Frozen during a burst, one step per window
  a_frozen_in_burst :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) burst_active_i |=> $stable(
      gain_q
  ));
  a_step_on_window :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) !window_end_i |=> $stable(
      gain_q
  ));
  a_step_size :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) 1'b1 |=> (gain_q >= $past(
      gain_q
  ) ? gain_q - $past(
      gain_q
  ) : $past(
      gain_q
  ) - gain_q) <= HmAgcWidth'($past(
      step_i
  )));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
