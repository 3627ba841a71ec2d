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
    assert (Width >= 1)
    else $fatal(1, "hm_valid_delay: Width must be at least 1");
  end

  // verilog_format: off
  // Check that nothing leaves during reset
  if (Depth > 0) begin : g_check_reset
    a_quiet_in_reset :
    assert property (@(posedge clk_i) disable iff (!reset_seen)
        !rst_ni |-> q_o == '0);
  end
  a_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      !$isunknown(q_o));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
