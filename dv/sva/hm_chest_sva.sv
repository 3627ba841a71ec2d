// Channel bank ownership checks

module hm_chest_sva
  import hm_pkg::*;
#(
    parameter int unsigned NumBanks = 2
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [NumBanks-1:0]                     bank_valid_o,
    input logic [NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst_o,
    input logic [NumBanks-1:0]                     bank_replay_o
);

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_owner_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        bank_valid_o[b] |=> !bank_valid_o[b] || ($stable(
        bank_burst_o[b]
    ) && $stable(
        bank_replay_o[b]
    )));
  end

  a_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      bank_valid_o[0] && bank_valid_o[1] |-> bank_burst_o[0] != bank_burst_o[1]
      || bank_replay_o[0] != bank_replay_o[1]);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_chest hm_chest_sva u_chest_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bank_valid_o (bank_valid_o),
    .bank_burst_o (bank_burst_o),
    .bank_replay_o(bank_replay_o)
);
