// Frame intake and channel read

module hm_eq_intake
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         bin_t       = hm_bin_t,
    parameter  type         desc_t      = hm_desc_t,
    parameter  type         cut_t       = hm_cut_t,
    localparam int unsigned NumAnt      = Build.num_antennas,
    localparam int unsigned NumBanks    = 2,
    localparam int unsigned NumSlots    = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth   = hm_clog2(NumSlots),
    localparam int unsigned MantWidth   = 17,
    localparam int unsigned ShiftWidth  = 6,
    localparam int unsigned ZShiftWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bin_valid_i,
    input bin_t bin_i,
    input logic desc_valid_i,
    input desc_t desc_i,
    input logic [NumBanks-1:0] bank_valid_i,
    input logic [NumBanks-1:0][HmBurstIdWidth-1:0] bank_burst_i,
    input logic [NumBanks-1:0] bank_replay_i,
    input logic [NumBanks-1:0][NumAnt-1:0][HmExpWidth-1:0] bank_exp_i,
    input logic [NumBanks-1:0][NumAnt-1:0][MantWidth-1:0] weight_mant_i,
    input logic [NumBanks-1:0][NumAnt-1:0][ShiftWidth-1:0] weight_shift_i,
    output logic [NumBanks-1:0] bank_release_o,
    output logic ch_rd_valid_o,
    output logic ch_rd_bank_o,
    output logic [HmBinWidth-1:0] ch_rd_bin_o,
    input logic [NumAnt-1:0][2*HmChanWidth-1:0] ch_rd_data_i,
    input logic cut_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input cut_t cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [HmBurstIdWidth-1:0] query_burst_o,
    input logic query_hit_i,
    input logic query_none_i,
    input logic [HmSymIdxWidth-1:0] query_last_i,
    output logic frame_valid_o,
    output desc_t frame_desc_o,
    output logic frame_no_bank_o,
    input logic [SlotWidth-1:0] alloc_slot_i,
    input logic alloc_discard_i,
    output logic ces_credit_o,
    output logic ces_credit_replay_o,
    output logic comb_valid_o,
    output logic comb_bin_start_o,
    output logic comb_bin_end_o,
    output logic comb_use_o,
    output logic [SlotWidth-1:0] comb_slot_o,
    output logic [HmBinWidth-1:0] comb_bin_o,
    output logic comb_frame_last_o,
    output logic signed [HmBinDataWidth-1:0] y_re_o,
    output logic signed [HmBinDataWidth-1:0] y_im_o,
    output logic signed [HmChanWidth-1:0] h_re_o,
    output logic signed [HmChanWidth-1:0] h_im_o,
    output logic [MantWidth-1:0] weight_mant_o,
    output logic signed [ZShiftWidth-1:0] shift_z_o,
    output logic [ShiftWidth-1:0] shift_d_o
);

  localparam int unsigned AntWidth = hm_clog2(NumAnt);
  localparam int unsigned DeltaWidth = HmExpWidth + 1;
  localparam int unsigned ChestLatency = HmChestReadLatency;
  localparam int unsigned ChanGainLog2 = HmBinDataWidth - HmChanWidth;

  typedef struct packed {
    logic replay;
    logic data;
    logic discard;
    logic has_bank;
    logic bank;
    logic [SlotWidth-1:0] slot;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic last_symbol;
    logic [HmMaxAntennas-1:0] ant_use;
    logic [HmMaxAntennas-1:0][HmExpWidth-1:0] exponent;
  } frame_ctx_t;

  typedef struct packed {
    logic data;
    logic bin_start;
    logic use_term;
    logic first;
    logic last;
    logic [SlotWidth-1:0] slot;
    logic [HmBinWidth-1:0] bin;
    logic [AntWidth-1:0] antenna;
    logic signed [HmBinDataWidth-1:0] re;
    logic signed [HmBinDataWidth-1:0] im;
    logic [MantWidth-1:0] weight_mant;
    logic signed [ZShiftWidth-1:0] shift_z;
    logic [ShiftWidth-1:0] shift_d;
  } beat_t;

  logic s1_valid_q;
  logic s1_desc_valid_q;
  bin_t s1_bin_q;
  desc_t s1_desc_q;
  frame_ctx_t ctx_q;
  frame_ctx_t new_ctx;
  frame_ctx_t ctx;
  logic bank_found;
  logic bank_pick;
  logic [HmBinWidth-1:0] prev_bin_q;
  logic in_frame_q;
  logic cut_hits_ctx;

  logic [AntWidth-1:0] antenna;
  logic signed [DeltaWidth-1:0] delta;
  beat_t s1_beat;
  logic s2_valid_q;
  beat_t s2_beat_q;
  logic s3_valid_q;
  // The first flag is not needed past the first stage
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t s3_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumAnt-1:0][2*HmChanWidth-1:0] chan_hold_q;
  logic [NumAnt-1:0][2*HmChanWidth-1:0] chan;

  logic [NumBanks-1:0] released_q;
  logic [NumBanks-1:0] any_done_q;
  logic [NumBanks-1:0][HmSymIdxWidth-1:0] last_done_q;
  logic frame_end;
  logic frame_final;
  logic [NumBanks-1:0] frame_release;
  logic [NumBanks-1:0] cut_release;
  logic [NumBanks-1:0] release_now;
  logic [NumBanks-1:0] late_release;
  logic [ChestLatency-1:0][NumBanks-1:0] late_q;
  logic [ChestLatency-1:0][NumBanks-1:0][HmBurstIdWidth-1:0] late_burst_q;

  // Register the input beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s1_desc_valid_q <= 1'b0;
    end else begin
      s1_valid_q      <= bin_valid_i;
      s1_desc_valid_q <= desc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_bin_q <= bin_i;
    if (desc_valid_i) begin
      s1_desc_q <= desc_i;
    end
  end

  // Find the frame's chest bank
  always_comb begin
    bank_found = 1'b0;
    bank_pick  = 1'b0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (bank_valid_i[b] && bank_burst_i[b] == s1_desc_q.burst_id &&
          bank_replay_i[b] == s1_desc_q.replay) begin
        bank_found = 1'b1;
        bank_pick  = 1'(b);
      end
    end
  end

  assign frame_valid_o = s1_valid_q && s1_bin_q.first && s1_desc_valid_q;
  assign frame_desc_o = s1_desc_q;
  assign frame_no_bank_o = !bank_found;

  assign new_ctx = '{
          replay: s1_desc_q.replay,
          data: s1_desc_q.kind == HmFrameData,
          discard: alloc_discard_i || !bank_found,
          has_bank: bank_found,
          bank: bank_pick,
          slot: alloc_slot_i,
          burst_id: s1_desc_q.burst_id,
          symbol: s1_desc_q.symbol,
          last_symbol: s1_desc_q.last_symbol,
          ant_use: s1_desc_q.ant_use,
          exponent: s1_desc_q.exponent
      };

  assign ctx = frame_valid_o ? new_ctx : ctx_q;

  // Discard the rest of a frame that a cut removes
  assign cut_hits_ctx = cut_valid_i && cut_i.burst_id == ctx.burst_id &&
      (cut_i.none_valid || ctx.symbol > cut_i.last_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q      <= '0;
      in_frame_q <= 1'b0;
      prev_bin_q <= '0;
    end else begin
      if (frame_valid_o || cut_hits_ctx) begin
        ctx_q <= ctx;
        if (cut_hits_ctx) begin
          ctx_q.discard <= 1'b1;
        end
      end
      if (s1_valid_q) begin
        prev_bin_q <= s1_bin_q.bin;
        in_frame_q <= !s1_bin_q.last;
      end
    end
  end

  // Per-beat weight and alignment
  assign antenna = AntWidth'(s1_bin_q.antenna);
  assign delta = DeltaWidth'(ctx.exponent[s1_bin_q.antenna]) -
      DeltaWidth'(bank_exp_i[ctx.bank][antenna]);

  always_comb begin
    s1_beat.data = ctx.data;
    s1_beat.bin_start = s1_bin_q.first || s1_bin_q.bin != prev_bin_q;
    s1_beat.use_term = ctx.data && !ctx.discard && !cut_hits_ctx && ctx.ant_use[s1_bin_q.antenna];
    s1_beat.first = s1_bin_q.first;
    s1_beat.last = s1_bin_q.last;
    s1_beat.slot = ctx.slot;
    s1_beat.bin = s1_bin_q.bin;
    s1_beat.antenna = antenna;
    s1_beat.re = s1_bin_q.re;
    s1_beat.im = s1_bin_q.im;
    s1_beat.weight_mant = weight_mant_i[ctx.bank][antenna];
    s1_beat.shift_z = ZShiftWidth'(weight_shift_i[ctx.bank][antenna]) +
        ZShiftWidth'(4 + ChanGainLog2) - ZShiftWidth'(delta);
    s1_beat.shift_d = weight_shift_i[ctx.bank][antenna];
  end

  // Read the channel at the first beat of every bin
  assign ch_rd_valid_o = s1_valid_q && s1_beat.bin_start && ctx.data && !ctx.discard;
  assign ch_rd_bank_o  = ctx.bank;
  assign ch_rd_bin_o   = s1_bin_q.bin;

  // Wait two clocks for the estimate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_beat_q <= s1_beat;
    s3_beat_q <= s2_beat_q;
    if (s3_valid_q && s3_beat_q.bin_start) begin
      chan_hold_q <= ch_rd_data_i;
    end
  end

  assign chan = s3_beat_q.bin_start ? ch_rd_data_i : chan_hold_q;

  // Beat to the combiner, the bin ends where the next one starts
  assign comb_valid_o = s3_valid_q && s3_beat_q.data;
  assign comb_bin_start_o = s3_beat_q.bin_start;
  assign comb_bin_end_o = s3_beat_q.last || (s2_valid_q && s2_beat_q.bin_start);
  assign comb_use_o = s3_beat_q.use_term;
  assign comb_slot_o = s3_beat_q.slot;
  assign comb_bin_o = s3_beat_q.bin;
  assign comb_frame_last_o = s3_beat_q.last;
  assign y_re_o = s3_beat_q.re;
  assign y_im_o = s3_beat_q.im;
  assign h_re_o = chan[s3_beat_q.antenna][2*HmChanWidth-1-:HmChanWidth];
  assign h_im_o = chan[s3_beat_q.antenna][HmChanWidth-1:0];
  assign weight_mant_o = s3_beat_q.weight_mant;
  assign shift_z_o = s3_beat_q.shift_z;
  assign shift_d_o = s3_beat_q.shift_d;

  // Channel-estimation frames return their credit at once
  assign ces_credit_o = s1_valid_q && s1_bin_q.last && !ctx.data;
  assign ces_credit_replay_o = ctx.replay;

  // Release a bank after its burst's last frame
  assign query_burst_o = ctx.burst_id;
  assign frame_end = s1_valid_q && s1_bin_q.last && ctx.data;
  assign frame_final = ctx.last_symbol ||
      (query_hit_i && (query_none_i || ctx.symbol >= query_last_i));

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      // A frame whose bank was already freed releases nothing, because its bank index is only a
      // default and the other bank can belong to another burst by then.
      frame_release[b] = frame_end && ctx.has_bank && ctx.bank == 1'(b) && frame_final;
      cut_release[b] = cut_valid_i && bank_burst_i[b] == cut_i.burst_id &&
          (cut_i.none_valid || (any_done_q[b] && last_done_q[b] >= cut_i.last_valid)) &&
          !(in_frame_q && ctx.data && ctx.has_bank && ctx.bank == 1'(b) &&
            ctx.symbol <= cut_i.last_valid);
      release_now[b] = (frame_release[b] || cut_release[b]) && bank_valid_i[b] && !released_q[b];
    end
  end

  // Hold the release after a last frame until its last estimate read has returned
  // The read of the frame's last bin leaves in the same clock as its last beat, and
  // hm_chest may free the bank before the read word is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
      late_burst_q <= '0;
    end else begin
      late_q[0] <= release_now & ~cut_release;
      late_burst_q[0] <= bank_burst_i;
      for (int unsigned d = 1; d < ChestLatency; d++) begin
        late_q[d] <= late_q[d-1];
        late_burst_q[d] <= late_burst_q[d-1];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      late_release[b] = late_q[ChestLatency-1][b] && bank_valid_i[b] &&
          bank_burst_i[b] == late_burst_q[ChestLatency-1][b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q  <= '0;
      any_done_q  <= '0;
      last_done_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (!bank_valid_i[b]) begin
          released_q[b] <= 1'b0;
          any_done_q[b] <= 1'b0;
        end else begin
          if (release_now[b]) begin
            released_q[b] <= 1'b1;
          end
          if (frame_end && ctx.bank == 1'(b) && !ctx.discard) begin
            any_done_q[b]  <= 1'b1;
            last_done_q[b] <= ctx.symbol;
          end
        end
      end
    end
  end

  assign bank_release_o = (release_now & cut_release) | late_release;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Descriptor beside every first beat, beats of a frame back to back
  a_desc_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      bin_valid_i && bin_i.first |-> desc_valid_i);
  a_frame_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      s1_valid_q && !s1_bin_q.last |=> s1_valid_q && !s1_bin_q.first);
  a_antenna_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      bin_valid_i |-> 32'(bin_i.antenna) < NumAnt);

  // A data frame finds its bank ready
  a_bank_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      frame_valid_o && s1_desc_q.kind == HmFrameData && !alloc_discard_i |-> bank_found);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
