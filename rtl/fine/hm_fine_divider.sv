// Saturating divider of the residual

module hm_fine_divider #(
    parameter int unsigned Width    = 62,
    parameter int unsigned OutWidth = 32,
    parameter int unsigned DropBits = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic signed [   Width-1:0] dividend_i,
    input  logic        [   Width-1:0] divisor_i,
    output logic                       busy_o,
    output logic                       done_o,
    output logic signed [OutWidth-1:0] quotient_o
);

  localparam int unsigned StepWidth = Width + 3;
  localparam int unsigned Steps = OutWidth / 2;
  localparam int unsigned HighShift = OutWidth - DropBits;
  localparam int unsigned LimitShift = OutWidth - 1 - DropBits;
  localparam int unsigned CountWidth = hm_pkg::hm_clog2(Steps);
  localparam logic signed [OutWidth-1:0] OutMax = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic signed [OutWidth-1:0] OutMin = {1'b1, {(OutWidth - 1) {1'b0}}};

  typedef enum logic [1:0] {
    DivideIdle,
    DivideLoad,
    DivideStep,
    DivideFinish
  } divide_state_e;

  divide_state_e state_q;
  logic [CountWidth-1:0] count_q;
  logic done_q;
  logic [Width-1:0] magnitude_q;
  logic negative_q;
  logic saturate_q;
  logic [StepWidth-1:0] remainder_q;
  logic [OutWidth-1:0] low_q;
  logic [OutWidth-1:0] quotient_q;
  logic signed [OutWidth-1:0] result_q;
  logic [StepWidth-1:0] divisor;
  logic [1:0] digit;
  logic [StepWidth-1:0] remainder_next;

  // Sequence one division
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivideIdle;
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        DivideIdle: begin
          if (start_i) begin
            state_q <= DivideLoad;
          end
        end
        DivideLoad: begin
          state_q <= DivideStep;
          count_q <= CountWidth'(Steps - 1);
        end
        DivideStep: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= DivideFinish;
          end
        end
        DivideFinish: begin
          state_q <= DivideIdle;
          done_q  <= 1'b1;
        end
        default: begin
          state_q <= DivideIdle;
        end
      endcase
    end
  end

  // Take the magnitude of the dividend
  always_ff @(posedge clk_i) begin
    if (state_q == DivideIdle && start_i) begin
      magnitude_q <= dividend_i[Width-1] ? Width'(-dividend_i) : Width'(dividend_i);
      negative_q  <= dividend_i[Width-1];
    end
  end

  // Bring down two dividend bits
  hm_radix4_step #(
      .Width(StepWidth)
  ) u_step (
      .clk_i      (clk_i),
      .load_i     (state_q == DivideIdle && start_i),
      .divisor_i  (StepWidth'(divisor_i)),
      .remainder_i(remainder_q),
      .bits_i     (low_q[OutWidth-1-:2]),
      .divisor_o  (divisor),
      .digit_o    (digit),
      .remainder_o(remainder_next)
  );

  // Start below the divisor unless the quotient saturates
  always_ff @(posedge clk_i) begin
    if (state_q == DivideLoad) begin
      saturate_q  <= (magnitude_q >> LimitShift) >= Width'(divisor);
      remainder_q <= StepWidth'(magnitude_q >> HighShift);
      low_q       <= {magnitude_q[HighShift-1:0], DropBits'(0)};
      quotient_q  <= '0;
    end else if (state_q == DivideStep) begin
      remainder_q <= remainder_next;
      low_q       <= low_q << 2;
      quotient_q  <= {quotient_q[OutWidth-3:0], digit};
    end
  end

  // Restore the sign, truncating toward zero
  always_ff @(posedge clk_i) begin
    if (state_q == DivideFinish) begin
      if (saturate_q) begin
        result_q <= negative_q ? OutMin : OutMax;
      end else begin
        result_q <= negative_q ? -signed'(quotient_q) : signed'(quotient_q);
      end
    end
  end

  assign busy_o     = state_q != DivideIdle;
  assign done_o     = done_q;
  assign quotient_o = result_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (OutWidth % 2 == 0 && OutWidth > DropBits + 1 && Width > OutWidth)
    else $fatal(1, "hm_fine_divider: widths out of range");
  end

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> state_q == DivideIdle);
  a_divisor_nonzero :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> divisor_i != '0);
  // The remainder stays below the divisor, so no quotient digit overflows
  a_remainder_bound :
  assert property (@(posedge clk_i) disable iff (checks_off)
      state_q == DivideStep && !saturate_q |-> remainder_q < divisor);
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (checks_off) done_o |=> !done_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
