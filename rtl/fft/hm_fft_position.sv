// FFT frame position counter

module hm_fft_position #(
    parameter int unsigned LaneWidth   = 3,
    parameter int unsigned VectorWidth = 11
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [  LaneWidth-1:0] lanes_i,
    input  logic                   valid_i,
    input  logic                   first_i,
    output logic [  LaneWidth-1:0] lane_o,
    output logic [VectorWidth-1:0] vector_o
);

  logic [  LaneWidth-1:0] lane_q;
  logic [VectorWidth-1:0] vector_q;

  // Restart at the first beat of a frame
  assign lane_o   = first_i ? '0 : lane_q;
  assign vector_o = first_i ? '0 : vector_q;

  // Step past the beat, antennas innermost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q   <= '0;
      vector_q <= '0;
    end else if (valid_i) begin
      if (lane_o + 1'b1 >= lanes_i) begin
        lane_q   <= '0;
        vector_q <= vector_o + 1'b1;
      end else begin
        lane_q   <= lane_o + 1'b1;
        vector_q <= vector_o;
      end
    end
  end

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_lane_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) valid_i |-> lane_o < lanes_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
