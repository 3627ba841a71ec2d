// Frame credit conservation checks

module hm_credit_sva
  import hm_pkg::*;
#(
    localparam int unsigned NumSlots   = HmSymbolCredits,
    localparam int unsigned TallyWidth = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                take,
    input logic [         1:0] sched_credits,
    input logic                arrive_data,
    input logic                ces_credit,
    input logic [NumSlots-1:0] slot_free,
    input logic [         2:0] eq_credits,
    input logic                alloc_found
);

  // Frames between the scheduler and hm_eq
  logic [TallyWidth-1:0] transit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transit_q <= '0;
    end else begin
      transit_q <= transit_q + TallyWidth'(take) - TallyWidth'(arrive_data)
          - TallyWidth'(ces_credit);
    end
  end

  logic [TallyWidth-1:0] held_count;
  logic [TallyWidth-1:0] tally;

  always_comb begin
    held_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      held_count = held_count + TallyWidth'(!slot_free[s]);
    end
  end

  assign tally = TallyWidth'(sched_credits) + transit_q + held_count + TallyWidth'(eq_credits);

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_credit_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tally == TallyWidth'(HmSymbolCredits));

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      TallyWidth'(sched_credits) <= TallyWidth'(HmSymbolCredits));

  a_take_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> sched_credits != '0);

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive_data |-> alloc_found);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_top hm_credit_sva u_credit_sva (
    .clk_i        (clk),
    .rst_ni       (rst_core_n),
    .take         (u_fft.u_sched.take),
    .sched_credits(u_fft.u_sched.credits_q),
    .arrive_data  (u_eq.u_slots.alloc),
    .ces_credit   (u_eq.ces_credit),
    .slot_free    (u_eq.u_slots.free),
    .eq_credits   (u_eq.u_slots.credits_q),
    .alloc_found  (u_eq.u_slots.alloc_found)
);
