// Reset synchronizer

module hm_reset_sync #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  // Keep the two flops as a pair of synchronizer cells with nothing between
  // them at synthesis
  // The output is an asynchronous reset for the logic behind it and is also
  // sampled by that logic's assertions
  /* verilator lint_off SYNCASYNCNET */
  (* keep *) logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  if (SyncAssert) begin : g_sync_assert
    // Sample the reset like data so that both edges are synchronous
    always_ff @(posedge clk_i) begin
      sync_q <= {sync_q[Stages-2:0], rst_ni};
    end
  end else begin : g_async_assert
    // Assert at once, release through both flops
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sync_q <= '0;
      end else begin
        sync_q <= {sync_q[Stages-2:0], 1'b1};
      end
    end
  end

  assign rst_no = sync_q[Stages-1];

`ifndef SYNTHESIS
  // Waive the mixed use of rst_ni, which the checks sample at the clock
  /* verilator lint_off SYNCASYNCNET */

  // Start the checks once reset is seen, because the first clock edge of a
  // simulation can meet the random power-up state
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  // verilog_format: off
  // Check that release never comes sooner than two edges
  // The flops of the synchronous mode hold power-up values until two edges
  // have passed in reset, so the check waits for them
  a_release_delay :
  assert property (@(posedge clk_i) disable iff (!reset_seen)
      $rose(rst_no) && $past(reset_seen, 2) |-> $past(rst_ni) && $past(rst_ni, 2));

  if (SyncAssert) begin : g_check_sync
    a_sync_release :
    assert property (@(posedge clk_i) disable iff (!reset_seen)
        rst_ni ##1 rst_ni |-> ##1 rst_no);
    a_sync_assert :
    assert property (@(posedge clk_i) disable iff (!reset_seen)
        !rst_ni |-> ##2 !rst_no);
  end else begin : g_check_async
    a_async_assert :
    assert property (@(posedge clk_i) disable iff (!reset_seen)
        !rst_ni |-> !rst_no);
  end
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
