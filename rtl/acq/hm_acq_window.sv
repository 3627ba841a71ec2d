// Shift registers of four neighbouring hypotheses

module hm_acq_window
  import hm_pkg::*;
  import hm_acq_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         tag_t       = hm_acq_tag_t,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned Lanes       = HmAcqLanes,
    localparam int unsigned LagWidth    = HmBinWidth
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic [HmMaxAntennas-1:0]                  mask_i,
    // The pass field is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_t                                      right_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  VectorWidth-1:0]                  read_a_data_i,
    input  logic [  VectorWidth-1:0]                  read_b_data_i,
    output logic [  VectorWidth-1:0]                  right_vector_o,
    output logic [  VectorWidth-1:0]                  left_vector_o,
    output logic                                      step_valid_o,
    output logic [     LagWidth-1:0]                  step_lag_o,
    output logic [        Lanes-1:0][VectorWidth-1:0] right_o,
    output logic [        Lanes-1:0][VectorWidth-1:0] left_o
);

  localparam int unsigned PreloadDepth = HmAcqPreloadDepth;
  localparam int unsigned ComponentWidth = 2 * HmCaptureWidth;

  typedef logic [VectorWidth-1:0] vector_t;

  vector_t right_new;
  vector_t left_new;
  vector_t left_hold_q;
  vector_t preload_q[PreloadDepth];
  logic [Lanes-1:0][VectorWidth-1:0] right_shift_q;
  logic [Lanes-1:0][VectorWidth-1:0] left_shift_q;
  logic step;
  logic step_valid_q;
  logic [LagWidth-1:0] step_lag_q;

  // Zero the antennas outside the burst's mask
  always_comb begin
    right_new = read_a_data_i;
    left_new  = read_b_data_i;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      if (!mask_i[a]) begin
        right_new[a*ComponentWidth+:ComponentWidth] = '0;
        left_new[a*ComponentWidth+:ComponentWidth]  = '0;
      end
    end
  end

  // Left data waits one clock for its right partner
  always_ff @(posedge clk_i) begin
    left_hold_q <= left_new;
  end

  assign step = right_tag_i.valid && !right_tag_i.preload;

  // Shift the right register down and the left one up
  always_ff @(posedge clk_i) begin
    if (right_tag_i.valid && right_tag_i.preload) begin
      preload_q[right_tag_i.slot] <= right_new;
    end
    if (step) begin
      if (right_tag_i.lag == '0) begin
        right_shift_q[0] <= preload_q[0];
        right_shift_q[1] <= preload_q[1];
        right_shift_q[2] <= preload_q[2];
        left_shift_q[1]  <= preload_q[0];
        left_shift_q[2]  <= preload_q[1];
        left_shift_q[3]  <= preload_q[2];
      end else begin
        right_shift_q[0] <= right_shift_q[1];
        right_shift_q[1] <= right_shift_q[2];
        right_shift_q[2] <= right_shift_q[3];
        left_shift_q[1]  <= left_shift_q[0];
        left_shift_q[2]  <= left_shift_q[1];
        left_shift_q[3]  <= left_shift_q[2];
      end
      right_shift_q[3] <= right_new;
      left_shift_q[0]  <= left_hold_q;
      if (right_tag_i.lag >= LagWidth'(1) && right_tag_i.lag <= LagWidth'(PreloadDepth)) begin
        preload_q[right_tag_i.lag-1] <= right_new;
      end
    end
  end

  // Mark each step for the pair products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_lag_q   <= '0;
    end else begin
      step_valid_q <= step && !clear_i;
      step_lag_q   <= right_tag_i.lag;
    end
  end

  assign right_vector_o = right_new;
  assign left_vector_o  = left_hold_q;
  assign step_valid_o   = step_valid_q;
  assign step_lag_o     = step_lag_q;
  assign right_o        = right_shift_q;
  assign left_o         = left_shift_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Preload slots in range
  a_preload_slot :
  assert property (@(posedge clk_i) disable iff (checks_off)
      right_tag_i.valid && right_tag_i.preload |-> 32'(right_tag_i.slot) < PreloadDepth);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
