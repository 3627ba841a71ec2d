// Valid delay line with reset

module hm_valid_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Depth == 0) begin : g_wire
    assign q_o = d_i;
  end else begin : g_regs
    logic [Width-1:0] stage_q[Depth];

    // Shift one stage per clock
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          stage_q[i] <= '0;
        end
      end else begin
        stage_q[0] <= d_i;
        for (int unsigned i = 1; i < Depth; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign q_o = stage_q[Depth-1];
  end

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Parameter checks
  initial begin
    assert (Width >= 1)
    else $fatal(1, "hm_valid_delay: Width must be at least 1");
  end

  // Nothing leaves during reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> q_o == '0 || Depth == 0);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(q_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
