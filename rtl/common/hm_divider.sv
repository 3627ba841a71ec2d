// Iterative restoring divider

module hm_divider #(
    parameter int unsigned Width = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic signed [Width-1:0] dividend_i,
    input  logic        [Width-1:0] divisor_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic signed [Width-1:0] quotient_o
);

  localparam int unsigned CountWidth = hm_pkg::hm_clog2(Width + 1);
  localparam logic [CountWidth-1:0] CountStart = CountWidth'(Width);

  logic busy_q;
  logic done_q;
  logic [CountWidth-1:0] count_q;
  logic [Width-1:0] remainder_q;
  logic [Width-1:0] work_q;
  logic [Width-1:0] divisor_q;
  logic negative_q;
  logic signed [Width-1:0] quotient_q;
  logic [Width:0] shifted;
  logic [Width+1:0] trial;
  logic fits;
  logic launch;
  logic finish;

  assign launch = start_i && !busy_q;
  assign finish = busy_q && (count_q == '0);

  // Bring down the next dividend bit and try to subtract
  assign shifted = {remainder_q, work_q[Width-1]};
  assign trial = {1'b0, shifted} - {2'b00, divisor_q};
  assign fits = !trial[Width+1];

  // Count the steps of one division
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= finish;
      if (launch) begin
        busy_q  <= 1'b1;
        count_q <= CountStart;
      end else if (finish) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Load the magnitudes, then shift in one quotient bit per clock
  always_ff @(posedge clk_i) begin
    if (launch) begin
      remainder_q <= '0;
      work_q      <= dividend_i[Width-1] ? -dividend_i : dividend_i;
      divisor_q   <= divisor_i;
      negative_q  <= dividend_i[Width-1];
    end else if (busy_q && !finish) begin
      remainder_q <= fits ? trial[Width-1:0] : shifted[Width-1:0];
      work_q      <= {work_q[Width-2:0], fits};
    end
  end

  // Restore the sign, truncating toward zero
  always_ff @(posedge clk_i) begin
    if (finish) begin
      quotient_q <= negative_q ? -work_q : work_q;
    end
  end

  assign busy_o     = busy_q;
  assign done_o     = done_q;
  assign quotient_o = quotient_q;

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
    else $fatal(1, "hm_divider: Width must be at least 2");
  end

  // verilog_format: off
  // Check the caller rules
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      start_i |-> !busy_o);
  a_divisor_nonzero :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      start_i |-> divisor_i != '0);

  // Check for one done pulse per division
  a_done_after_busy :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      done_o |-> !busy_o && $past(busy_o));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      done_o |=> !done_o);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      count_q <= CountStart);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
