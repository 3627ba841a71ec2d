// Saturating peak metric divider

module hm_acq_metric #(
    parameter int unsigned PowerWidth  = 32,
    parameter int unsigned MetricWidth = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic [ PowerWidth-1:0] power_i,
    input  logic [ PowerWidth-1:0] square_i,
    output logic                   done_o,
    output logic [MetricWidth-1:0] metric_o
);

  localparam int unsigned StepWidth = PowerWidth + 3;
  localparam int unsigned Steps = MetricWidth / 2;
  localparam int unsigned CountWidth = hm_pkg::hm_clog2(Steps);

  logic busy_q;
  logic done_q;
  logic [CountWidth-1:0] count_q;
  logic empty_q;
  logic saturate_q;
  logic [StepWidth-1:0] remainder_q;
  logic [MetricWidth-1:0] quotient_q;
  logic [StepWidth-1:0] divisor;
  logic [1:0] digit;
  logic [StepWidth-1:0] remainder_next;

  // Count the steps of one division
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= busy_q && count_q == '0;
      if (start_i && !busy_q) begin
        busy_q  <= 1'b1;
        count_q <= CountWidth'(Steps - 1);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == '0) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Bring down two zero bits of the fraction
  hm_radix4_step #(
      .Width(StepWidth)
  ) u_step (
      .clk_i      (clk_i),
      .load_i     (start_i && !busy_q),
      .divisor_i  (StepWidth'(square_i)),
      .remainder_i(remainder_q),
      .bits_i     (2'b00),
      .divisor_o  (divisor),
      .digit_o    (digit),
      .remainder_o(remainder_next)
  );

  // Start from the power, which is below the square unless the metric saturates
  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      empty_q     <= square_i == '0;
      saturate_q  <= power_i >= square_i;
      remainder_q <= StepWidth'(power_i);
      quotient_q  <= '0;
    end else if (busy_q) begin
      remainder_q <= remainder_next;
      quotient_q  <= {quotient_q[MetricWidth-3:0], digit};
    end
  end

  always_comb begin
    if (empty_q) begin
      metric_o = '0;
    end else if (saturate_q) begin
      metric_o = '1;
    end else begin
      metric_o = quotient_q;
    end
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> !busy_q);
  // The remainder stays below the square, so no quotient digit overflows
  a_remainder_bound :
  assert property (@(posedge clk_i) disable iff (checks_off)
      busy_q && !empty_q && !saturate_q |-> remainder_q < divisor);
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (checks_off) done_o |=> !done_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
