// Datapath delay line

module hm_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    // Unused when Depth is zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Depth == 0) begin : g_wire
    assign q_o = d_i;
  end else begin : g_regs
    logic [Width-1:0] stage_q[Depth];

    // Shift one stage per clock
    always_ff @(posedge clk_i) begin
      stage_q[0] <= d_i;
      for (int unsigned i = 1; i < Depth; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end

    assign q_o = stage_q[Depth-1];
  end

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (Width >= 1)
    else $fatal(1, "hm_delay: Width must be at least 1");
  end
`endif

endmodule
