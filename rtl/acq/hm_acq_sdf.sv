// Run-time length delay-feedback transform

module hm_acq_sdf #(
    parameter  int unsigned MaxStages  = 10,
    parameter  int unsigned Channels   = 8,
    parameter  int unsigned DataWidth  = 16,
    localparam int unsigned WordWidth  = 2 * DataWidth,
    localparam int unsigned StageWidth = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    input  logic [StageWidth-1:0]                stages_i,
    input  logic                                 in_valid_i,
    input  logic [  Channels-1:0][WordWidth-1:0] in_data_i,
    output logic                                 out_valid_o,
    output logic [  Channels-1:0][WordWidth-1:0] out_data_o
);

  logic [MaxStages-1:0] stage_in_valid;
  logic [MaxStages-1:0] stage_out_valid;
  logic [Channels-1:0][WordWidth-1:0] stage_in_data[MaxStages];
  logic [Channels-1:0][WordWidth-1:0] stage_out_data[MaxStages];

  // Enter at stage stages_i - 1 and bypass the larger ones
  for (genvar s = 0; s < MaxStages; s++) begin : g_stage
    if (s == MaxStages - 1) begin : g_top
      assign stage_in_valid[s] = in_valid_i && (32'(stages_i) == s + 1);
      assign stage_in_data[s]  = in_data_i;
    end else begin : g_inner
      assign stage_in_valid[s] = (32'(stages_i) == s + 1) ? in_valid_i : stage_out_valid[s+1];
      assign stage_in_data[s]  = (32'(stages_i) == s + 1) ? in_data_i : stage_out_data[s+1];
    end

    hm_acq_sdf_stage #(
        .Stage    (s),
        .Channels (Channels),
        .DataWidth(DataWidth)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (stage_in_valid[s]),
        .in_data_i  (stage_in_data[s]),
        .out_valid_o(stage_out_valid[s]),
        .out_data_o (stage_out_data[s])
    );
  end

  assign out_valid_o = stage_out_valid[0];
  assign out_data_o  = stage_out_data[0];

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_stages_range :
  assert property (@(posedge clk_i) disable iff (checks_off) in_valid_i |->
      stages_i >= 1 && 32'(stages_i) <= MaxStages);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
