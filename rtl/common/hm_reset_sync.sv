// Reset synchronizer

module hm_reset_sync #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  // Synchronizer cells. Synthesis keeps these two flops as a pair and places
  // nothing between them.
  (* keep *) logic [Stages-1:0] sync_q;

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
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Release two edges after the input
  a_release :
  assert property (@(posedge clk_i) rst_ni ##1 rst_ni |-> ##1 rst_no);

  if (SyncAssert) begin : g_check_sync
    a_sync_assert :
    assert property (@(posedge clk_i) !rst_ni |-> ##2 !rst_no);
  end else begin : g_check_async
    a_async_assert :
    assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
