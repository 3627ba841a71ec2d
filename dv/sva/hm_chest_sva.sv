// Channel bank ownership checks

module hm_chest_sva
  import hm_pkg::*;
#(
    parameter int unsigned NumBanks = 2
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    bin_valid_i,
    input hm_bin_t                                 bin_i,
    input hm_desc_t                                desc_i,
    input logic [NumBanks-1:0]                     bank_valid_o,
    input logic [NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst_o,
    input logic [NumBanks-1:0]                     bank_replay_o,
    input logic                                    error_o,
    input logic                                    cut_valid_i,
    input hm_cut_t                                 cut_i,
    input logic                                    frame_cut_i
);

  // Register each frame start as the unit does
  logic entry_q;
  logic entry_first_q;
  logic entry_data_q;
  logic entry_replay_q;
  logic [HmBurstIdWidth-1:0] entry_burst_q;
  logic [NumBanks-1:0] data_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q        <= 1'b0;
      entry_first_q  <= 1'b0;
      entry_data_q   <= 1'b0;
      entry_replay_q <= 1'b0;
      entry_burst_q  <= '0;
    end else begin
      entry_q        <= bin_valid_i && bin_i.first;
      entry_first_q  <= desc_i.kind == HmFrameCes1;
      entry_data_q   <= desc_i.kind == HmFrameData;
      entry_replay_q <= desc_i.replay;
      entry_burst_q  <= desc_i.burst_id;
    end
  end

  // Note a data frame of each bank's burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_seen_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (!bank_valid_o[b]) begin
          data_seen_q[b] <= 1'b0;
        end else if (entry_q && entry_data_q && entry_burst_q == bank_burst_o[b] &&
                     entry_replay_q == bank_replay_o[b]) begin
          data_seen_q[b] <= 1'b1;
        end
      end
    end
  end

  // Mark every burst cut with no valid symbol until a CES1 of its id starts
  // A live CES1 clears the mark too, so that an id reused 256 bursts later starts clean. A
  // burst cut before its own live CES1 arrives is then not checked.
  logic [(1 << HmBurstIdWidth)-1:0] cut_none_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_none_q <= '0;
    end else begin
      if (entry_q && entry_first_q) begin
        cut_none_q[entry_burst_q] <= 1'b0;
      end
      if (cut_valid_i && cut_i.none_valid) begin
        cut_none_q[cut_i.burst_id] <= 1'b1;
      end
    end
  end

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

    // A bank that no data frame has reached is freed by the CES1 of another burst in its context
    a_stale_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        entry_q && entry_first_q && bank_valid_o[b] && !data_seen_q[b] &&
        bank_replay_o[b] == entry_replay_q && bank_burst_o[b] != entry_burst_q
        |=> !bank_valid_o[b]);
  end

  a_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      bank_valid_o[0] && bank_valid_o[1] |-> bank_burst_o[0] != bank_burst_o[1]
      || bank_replay_o[0] != bank_replay_o[1]);

  // The frame scheduler starts a CES1 only into a free bank and keeps each context in burst
  // order, so no frame finds its bank missing
  a_no_bank_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) !error_o);

  // The cut memory still holds the cut of a replayed CES1 when the frame arrives, because at
  // most four cuts with no valid symbol fall within one frame's flight in the replay context
  a_replay_cut_remembered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      entry_q && entry_first_q && entry_replay_q && cut_none_q[entry_burst_q] |-> frame_cut_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_chest hm_chest_sva u_chest_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bin_valid_i  (bin_valid_i),
    .bin_i        (bin_i),
    .desc_i       (desc_i),
    .bank_valid_o (bank_valid_o),
    .bank_burst_o (bank_burst_o),
    .bank_replay_o(bank_replay_o),
    .error_o      (error_o),
    .cut_valid_i  (cut_valid_i),
    .cut_i        (cut_i),
    .frame_cut_i  (frame_cut)
);
