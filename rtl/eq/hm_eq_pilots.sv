// Pilot capture for hm_track

module hm_eq_pilots
  import hm_pkg::*;
#(
    parameter  type         desc_t    = hm_desc_t,
    parameter  type         pilot_t   = hm_pilot_t,
    localparam int unsigned NumSlots  = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth = hm_clog2(NumSlots)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  hm_cfg_slots_t                  cfg_slots_i,
    input  logic                           alloc_i,
    input  logic          [ SlotWidth-1:0] alloc_slot_i,
    input  desc_t                          alloc_desc_i,
    input  logic                           bin_valid_i,
    input  logic          [ SlotWidth-1:0] bin_slot_i,
    input  logic          [HmBinWidth-1:0] bin_i,
    input  logic signed   [ HmEqWidth-1:0] x_re_i,
    input  logic signed   [ HmEqWidth-1:0] x_im_i,
    input  logic                           start_i,
    input  logic          [ SlotWidth-1:0] start_slot_i,
    output logic                           pilot_valid_o,
    output pilot_t                         pilot_o,
    output logic                           pilot_desc_valid_o,
    output desc_t                          pilot_desc_o
);

  localparam int unsigned Pairs = HmMaxPilotPairs;
  localparam int unsigned PairWidth = hm_clog2(Pairs);
  localparam int unsigned NumFiles = 2;

  typedef struct packed {
    logic signed [HmEqWidth-1:0] re;
    logic signed [HmEqWidth-1:0] im;
  } value_t;

  desc_t desc_q[NumFiles];
  value_t lower_q[NumFiles][Pairs];
  value_t upper_q[NumFiles][Pairs];
  logic [NumSlots-1:0] file_of_slot_q;
  logic next_file_q;
  logic capture_file;
  // Only the pilot map and the FFT size are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t capture_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmBinWidth-1:0] bin_mask;
  logic [Pairs-1:0] lower_hit;
  logic [Pairs-1:0] upper_hit;

  logic sending_q;
  logic send_file_q;
  logic [HmPilotCountWidth-1:0] send_pair_q;
  logic [HmPilotCountWidth-1:0] send_last;
  logic first_q;

  // Give each data frame the other register file than the frame before
  // Two files are enough, because the pilots of a frame leave within 16
  // clocks of its last bin and the frame after next starts at least 128
  // bins later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_file_q <= 1'b0;
      file_of_slot_q <= '0;
    end else if (alloc_i) begin
      next_file_q <= !next_file_q;
      file_of_slot_q[alloc_slot_i] <= next_file_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      desc_q[next_file_q] <= alloc_desc_i;
    end
  end

  // Match the combined bin against the frame's pilot map
  assign capture_file = file_of_slot_q[bin_slot_i];
  assign capture_cfg = cfg_slots_i[desc_q[capture_file].slot];
  assign bin_mask = HmBinWidth'((2 ** capture_cfg.fft_log2) - 1);

  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      lower_hit[p] = p < 32'(capture_cfg.pilot_pairs) &&
          bin_i == (capture_cfg.pilot_bin[p] & bin_mask);
      upper_hit[p] = p < 32'(capture_cfg.pilot_pairs) &&
          bin_i == ((capture_cfg.pilot_bin[p] + 1'b1) & bin_mask);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      if (bin_valid_i && lower_hit[p]) begin
        lower_q[capture_file][p] <= '{re: x_re_i, im: x_im_i};
      end
      if (bin_valid_i && upper_hit[p]) begin
        upper_q[capture_file][p] <= '{re: x_re_i, im: x_im_i};
      end
    end
  end

  // Send the pairs in ascending order, one per clock
  assign send_last = cfg_slots_i[desc_q[send_file_q].slot].pilot_pairs - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q   <= 1'b0;
      send_file_q <= 1'b0;
      send_pair_q <= '0;
      first_q     <= 1'b0;
    end else if (start_i) begin
      sending_q   <= 1'b1;
      send_file_q <= file_of_slot_q[start_slot_i];
      send_pair_q <= '0;
      first_q     <= 1'b1;
    end else if (sending_q) begin
      first_q <= 1'b0;
      if (send_pair_q == send_last) begin
        sending_q <= 1'b0;
      end else begin
        send_pair_q <= send_pair_q + 1'b1;
      end
    end
  end

  always_comb begin
    pilot_o = '0;
    pilot_o.first = first_q;
    pilot_o.last = send_pair_q == send_last;
    pilot_o.pair = send_pair_q;
    pilot_o.lower_re = lower_q[send_file_q][PairWidth'(send_pair_q)].re;
    pilot_o.lower_im = lower_q[send_file_q][PairWidth'(send_pair_q)].im;
    pilot_o.upper_re = upper_q[send_file_q][PairWidth'(send_pair_q)].re;
    pilot_o.upper_im = upper_q[send_file_q][PairWidth'(send_pair_q)].im;
  end

  assign pilot_valid_o = sending_q;
  assign pilot_desc_valid_o = sending_q && first_q;
  assign pilot_desc_o = desc_q[send_file_q];

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // A frame's pilots leave before the next frame's pilots start
  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0) start_i |-> !sending_q);
  a_pair_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      sending_q |-> send_pair_q <= send_last);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
