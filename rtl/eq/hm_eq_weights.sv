// Per-antenna noise weights

module hm_eq_weights
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build      = HmBuildLarge,
    localparam int unsigned NumAnt     = Build.num_antennas,
    localparam int unsigned NumBanks   = 2,
    localparam int unsigned MantWidth  = 17,
    localparam int unsigned ShiftWidth = 6
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic [NumBanks-1:0]                               bank_ready_i,
    input  logic [NumBanks-1:0][NumAnt-1:0][HmNoiseWidth-1:0] noise_var_i,
    output logic [NumBanks-1:0][NumAnt-1:0][   MantWidth-1:0] weight_mant_o,
    output logic [NumBanks-1:0][NumAnt-1:0][  ShiftWidth-1:0] weight_shift_o,
    output logic [NumBanks-1:0]                               weight_ready_o
);

  localparam int unsigned Entries = NumBanks * NumAnt;
  localparam int unsigned EntryWidth = hm_clog2(Entries);
  localparam int unsigned RecipWidth = 16;
  localparam int unsigned MantissaBits = 11;
  localparam int unsigned ExpBits = HmNoiseWidth - MantissaBits;
  localparam int unsigned ZeroWidth = hm_clog2(RecipWidth + 1);

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic generation;
    logic [ExpBits-1:0] exponent;
  } norm_user_t;

  typedef struct packed {
    norm_user_t head;
    logic [ZeroWidth-1:0] zeros;
  } recip_user_t;

  logic [Entries-1:0] requested_q;
  logic [Entries-1:0] done_q;
  logic [NumBanks-1:0] generation_q;
  logic [Entries-1:0] wanted;
  logic issue;
  logic [EntryWidth-1:0] issue_entry;
  logic [HmNoiseWidth-1:0] issue_noise;
  logic [MantissaBits-1:0] issue_mantissa;
  norm_user_t issue_user;

  logic norm_valid;
  norm_user_t norm_user;
  logic [RecipWidth-1:0] norm_value;
  logic [ZeroWidth-1:0] norm_zeros;
  recip_user_t recip_in_user;

  logic recip_valid;
  recip_user_t recip_user;
  logic [RecipWidth:0] recip_value;
  logic [EntryWidth-1:0] back_entry;
  logic back_bank;
  logic back_current;

  logic [Entries-1:0][MantWidth-1:0] mant_q;
  logic [Entries-1:0][ShiftWidth-1:0] shift_q;

  // Pick the lowest entry of a ready bank still without a weight
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      wanted[e] = bank_ready_i[e/NumAnt] && !requested_q[e];
    end
    issue = 1'b0;
    issue_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (wanted[e]) begin
        issue = 1'b1;
        issue_entry = EntryWidth'(e);
      end
    end
  end

  assign issue_noise = noise_var_i[32'(issue_entry)/NumAnt][32'(issue_entry)%NumAnt];

  // Take a zero mantissa as one
  assign issue_mantissa = (issue_noise[MantissaBits-1:0] == '0) ? MantissaBits'(1) :
      issue_noise[MantissaBits-1:0];

  assign issue_user = '{
          entry: issue_entry,
          generation: generation_q[32'(issue_entry)/NumAnt],
          exponent: issue_noise[HmNoiseWidth-1-:ExpBits]
      };

  hm_normalize #(
      .Width(RecipWidth),
      .T    (norm_user_t)
  ) u_normalize (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_user_i  (issue_user),
      .value_i    ({issue_mantissa, (RecipWidth - MantissaBits)'(0)}),
      .out_valid_o(norm_valid),
      .out_user_o (norm_user),
      .norm_o     (norm_value),
      .shift_o    (norm_zeros)
  );

  assign recip_in_user = '{head: norm_user, zeros: norm_zeros};

  hm_recip #(
      .Width(RecipWidth),
      .T    (recip_user_t)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (norm_valid),
      .in_user_i  (recip_in_user),
      .d_i        (norm_value),
      .out_valid_o(recip_valid),
      .out_user_o (recip_user),
      .q_o        (recip_value)
  );

  assign back_entry = recip_user.head.entry;
  assign back_bank = 1'(32'(back_entry) / NumAnt);
  assign back_current = recip_user.head.generation == generation_q[back_bank];

  // Request and completion flags, restarted whenever a bank leaves ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q  <= '0;
      done_q       <= '0;
      generation_q <= '0;
    end else begin
      if (issue) begin
        requested_q[issue_entry] <= 1'b1;
      end
      if (recip_valid && back_current) begin
        done_q[back_entry] <= 1'b1;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (!bank_ready_i[b]) begin
          requested_q[b*NumAnt+:NumAnt] <= '0;
          done_q[b*NumAnt+:NumAnt] <= '0;
          if (|requested_q[b*NumAnt+:NumAnt]) begin
            generation_q[b] <= !generation_q[b];
          end
        end
      end
    end
  end

  // Weight registers
  always_ff @(posedge clk_i) begin
    if (recip_valid && back_current) begin
      mant_q[back_entry] <= recip_value;
      shift_q[back_entry] <= ShiftWidth'(MantissaBits + 32'(recip_user.head.exponent) -
                                         32'(recip_user.zeros));
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign weight_ready_o[b] = &done_q[b*NumAnt+:NumAnt];
    for (genvar a = 0; a < NumAnt; a++) begin : g_ant
      assign weight_mant_o[b][a]  = mant_q[b*NumAnt+a];
      assign weight_shift_o[b][a] = shift_q[b*NumAnt+a];
    end
  end

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // A weight is complete only after it was requested
  a_done_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      (done_q & ~requested_q) == '0);
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      recip_valid && back_current |-> recip_user.zeros <= ZeroWidth'(MantissaBits - 1));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
