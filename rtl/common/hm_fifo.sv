// First-word-fall-through FIFO in flops

module hm_fifo #(
    parameter  type         T          = logic,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = hm_pkg::hm_clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  T                      in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = hm_pkg::hm_clog2(Depth);
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(Depth);
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(Depth - 1);

  T entry_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic alive_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Hold ready low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Advance the pointers and the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrLast) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrLast) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store the word
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = alive_q && (count_q != CountFull);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = entry_q[read_ptr_q];
  assign count_o     = count_q;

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
    assert (Depth >= 1)
    else $fatal(1, "hm_fifo: Depth must be at least 1");
  end

  // verilog_format: off
  // Check that nothing is accepted in reset
  a_ready_in_reset :
  assert property (@(posedge clk_i) disable iff (!reset_seen)
      !rst_ni |-> !in_ready_o);

  // Check the occupancy
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      push |-> count_q < CountFull);
  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      pop |-> count_q != '0);
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      count_q <= CountFull);
  a_count_step :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      count_q == $past(count_q) + CountWidth'($past(push)) - CountWidth'($past(pop)));

  // Check that the output holds under backpressure
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      !$isunknown(in_valid_i) && !$isunknown(out_ready_i));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
