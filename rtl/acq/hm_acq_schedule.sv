// Capture read schedule of the hypothesis engine

module hm_acq_schedule
  import hm_pkg::*;
  import hm_acq_pkg::*;
#(
    parameter  type         tag_t     = hm_acq_tag_t,
    localparam int unsigned PassWidth = HmAcqPassWidth,
    localparam int unsigned LagWidth  = HmBinWidth
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      idle_i,
    input  logic                      run_i,
    input  logic                      clear_i,
    input  logic [   HmTimeWidth-1:0] base_i,
    input  logic [HmFftLog2Width-1:0] fft_log2_i,
    input  logic [       PassWidth:0] passes_i,
    input  logic [      LagWidth-1:0] half_i,
    output logic                      read_a_en_o,
    output logic [   HmTimeWidth-1:0] read_a_time_o,
    output logic                      read_b_en_o,
    output logic [   HmTimeWidth-1:0] read_b_time_o,
    output tag_t                      right_tag_o
);

  logic [LagWidth-1:0] last_lag;
  logic [HmTimeWidth-1:0] first_time;
  logic [1:0] preload_q;
  logic [HmTimeWidth-1:0] right_time_q;
  logic [LagWidth-1:0] right_lag_q;
  logic [PassWidth:0] right_pass_q;
  logic [HmTimeWidth-1:0] left_time_q;
  logic [LagWidth-1:0] left_lag_q;
  logic [PassWidth:0] left_pass_q;
  logic right_read;
  logic left_read;
  tag_t right_tag;
  tag_t left_tag;
  tag_t right_tag_q;
  tag_t left_tag_q;
  // Kept whole for the pairing check
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t left_tag_hold_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_lag   = half_i - 1'b1;
  assign first_time = base_i + (HmTimeWidth'(3) << (fft_log2_i - 1));

  // Right reads: three preload vectors, then one new vector per step
  assign right_read = run_i && right_pass_q < passes_i;
  assign left_read  = run_i && preload_q >= 2'd2 && left_pass_q < passes_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preload_q    <= '0;
      right_time_q <= '0;
      right_lag_q  <= '0;
      right_pass_q <= '0;
      left_time_q  <= '0;
      left_lag_q   <= '0;
      left_pass_q  <= '0;
    end else if (idle_i) begin
      preload_q    <= '0;
      right_time_q <= first_time;
      right_lag_q  <= '0;
      right_pass_q <= '0;
      left_time_q  <= first_time - 1'b1;
      left_lag_q   <= '0;
      left_pass_q  <= '0;
    end else begin
      if (right_read) begin
        if (preload_q != 2'd3) begin
          preload_q    <= preload_q + 1'b1;
          right_time_q <= right_time_q + 1'b1;
        end else if (right_lag_q == last_lag) begin
          right_lag_q  <= '0;
          right_pass_q <= right_pass_q + 1'b1;
          right_time_q <= right_time_q + HmTimeWidth'(5) - HmTimeWidth'(half_i);
        end else begin
          right_lag_q  <= right_lag_q + 1'b1;
          right_time_q <= right_time_q + 1'b1;
        end
      end
      if (left_read) begin
        if (left_lag_q == last_lag) begin
          left_lag_q  <= '0;
          left_pass_q <= left_pass_q + 1'b1;
          left_time_q <= left_time_q + HmTimeWidth'(half_i) + HmTimeWidth'(3);
        end else begin
          left_lag_q  <= left_lag_q + 1'b1;
          left_time_q <= left_time_q - 1'b1;
        end
      end
    end
  end

  assign right_tag = '{
          valid: right_read,
          preload: preload_q != 2'd3,
          slot: preload_q,
          lag: right_lag_q,
          pass: right_pass_q[PassWidth-1:0]
      };
  assign left_tag = '{
          valid: left_read,
          preload: 1'b0,
          slot: '0,
          lag: left_lag_q,
          pass: left_pass_q[PassWidth-1:0]
      };

  assign read_a_en_o = right_read;
  assign read_a_time_o = right_time_q;
  assign read_b_en_o = left_read;
  assign read_b_time_o = left_time_q;

  // Return the tags with the read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_tag_q     <= '0;
      left_tag_q      <= '0;
      left_tag_hold_q <= '0;
    end else if (clear_i) begin
      right_tag_q     <= '0;
      left_tag_q      <= '0;
      left_tag_hold_q <= '0;
    end else begin
      right_tag_q     <= right_tag;
      left_tag_q      <= left_tag;
      left_tag_hold_q <= left_tag_q;
    end
  end

  assign right_tag_o = right_tag_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // A step has its left partner from the same pass and lag
  a_step_pairs :
  assert property (@(posedge clk_i) disable iff (checks_off || clear_i)
      right_tag_q.valid && !right_tag_q.preload |->
      left_tag_hold_q.valid && left_tag_hold_q.lag == right_tag_q.lag &&
      left_tag_hold_q.pass == right_tag_q.pass);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
