// Two-entry skid buffer

module hm_skid #(
    parameter type T          = logic,
    parameter bit  CheckInput = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic in_ready_q;
  logic out_valid_q;
  logic skid_valid_q;
  T out_data_q;
  T skid_data_q;
  logic push;
  logic load;

  assign push = in_valid_i && in_ready_q;
  assign load = !out_valid_q || out_ready_i;

  // Move the valid flags and register ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q  <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
        in_ready_q   <= 1'b1;
      end else if (push) begin
        skid_valid_q <= 1'b1;
        in_ready_q   <= 1'b0;
      end else begin
        in_ready_q <= !skid_valid_q;
      end
    end
  end

  // Load the output or the skid register
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!load && push) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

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

  // verilog_format: off
  // Check that nothing is accepted in reset
  a_ready_in_reset :
  assert property (@(posedge clk_i) disable iff (!reset_seen)
      !rst_ni |-> !in_ready_o && !out_valid_o);

  // Check that ready means a free skid entry
  a_ready_skid :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_ready_q |-> !skid_valid_q);
  a_skid_behind_out :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      skid_valid_q |-> out_valid_q);

  // Check the AXI4-Stream rules on the output
  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o && !out_ready_i |=> out_valid_o);
  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o && !out_ready_i |=> $stable(out_data_o));

  // Check the AXI4-Stream rules on the input
  if (CheckInput) begin : g_check_input
    a_in_valid_held :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        in_valid_i && !in_ready_o |=> in_valid_i);
    a_in_data_stable :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        in_valid_i && !in_ready_o |=> $stable(in_data_i));
  end
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
