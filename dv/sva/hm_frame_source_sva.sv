// Frame request progress checks

module hm_frame_source_sva
  import hm_pkg::*;
#(
    parameter int unsigned NumAntennas = 4,
    localparam int unsigned Latency = 3,
    localparam int unsigned BeatWidth = HmMaxFftLog2 + HmAntIdxWidth + 1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           req_valid_i,
    input logic           req_ready_o,
    input logic           cut_valid_i,
    input hm_cut_t        cut_i,
    // Only the size, mask and descriptor of a request and the flags of a beat are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hm_frame_req_t  req_i,
    input logic           beat_valid_o,
    input hm_frame_beat_t beat_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           desc_valid_o,
    input hm_desc_t       desc_o
);

  logic grant;
  logic [BeatWidth-1:0] lanes;
  logic [BeatWidth-1:0] beats;

  assign grant = req_valid_i && req_ready_o;

  always_comb begin
    lanes = '0;
    for (int a = 0; a < NumAntennas; a++) begin
      lanes = lanes + BeatWidth'(req_i.ant_mask[a]);
    end
  end

  assign beats = lanes << req_i.fft_log2;

  // Keep the last live cut until a request of another burst is taken
  logic cut_held_q;
  logic [HmBurstIdWidth-1:0] cut_burst_q;
  logic [HmSymIdxWidth-1:0] cut_last_valid_q;
  logic cut_none_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_held_q <= 1'b0;
      cut_burst_q <= '0;
      cut_last_valid_q <= '0;
      cut_none_valid_q <= 1'b0;
    end else if (cut_valid_i && !cut_i.replay) begin
      cut_held_q <= 1'b1;
      cut_burst_q <= cut_i.burst_id;
      cut_last_valid_q <= cut_i.last_valid;
      cut_none_valid_q <= cut_i.none_valid;
    end else if (grant && req_i.desc.burst_id != cut_burst_q) begin
      cut_held_q <= 1'b0;
    end
  end

  // Count the beats owed from the clock after each grant
  logic [BeatWidth-1:0] owed_q;
  logic [BeatWidth-1:0] owed_lanes_q;
  logic owed_first_q;
  logic owed_live_q;
  hm_frame_kind_e owed_kind_q;
  logic [HmBurstIdWidth-1:0] owed_burst_q;
  logic [HmSymIdxWidth-1:0] owed_symbol_q;
  logic owed_valid;
  logic owed_last;
  logic owed_stop;
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_lanes_q <= '0;
      owed_first_q <= 1'b0;
      owed_live_q <= 1'b0;
      owed_kind_q <= HmFrameCes1;
      owed_burst_q <= '0;
      owed_symbol_q <= '0;
      alive_q <= 1'b0;
    end else begin
      owed_q <= grant ? beats : (owed_valid && !owed_stop ? owed_q - 1'b1 : '0);
      owed_first_q <= grant;
      alive_q <= 1'b1;
      if (grant) begin
        owed_lanes_q  <= lanes;
        owed_live_q   <= !req_i.desc.replay;
        owed_kind_q   <= req_i.desc.kind;
        owed_burst_q  <= req_i.desc.burst_id;
        owed_symbol_q <= req_i.desc.symbol;
      end
    end
  end

  assign owed_valid = owed_q != '0;
  assign owed_last = owed_q == BeatWidth'(1);

  // Stop a live data frame beyond the kept cut, or the CES2 frame of a burst cut with none
  // valid, while its last vector is still unread
  assign owed_stop = owed_valid && cut_held_q && owed_live_q && owed_burst_q == cut_burst_q
      && ((owed_kind_q == HmFrameData && (cut_none_valid_q || owed_symbol_q > cut_last_valid_q))
      || (owed_kind_q == HmFrameCes2 && cut_none_valid_q)) && owed_q > owed_lanes_q;

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      req_ready_o == (alive_q && (!owed_valid || owed_last)));

  a_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      grant |-> ##Latency desc_valid_o && desc_o == $past(
      req_i.desc, Latency
  ));

  a_answer_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) desc_valid_o |-> $past(
      owed_valid && owed_first_q, Latency - 1
  ));

  a_beats_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) ##(Latency-1) beat_valid_o == $past(
      owed_valid, Latency - 1
  ));

  a_beat_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      ##(Latency - 1) beat_valid_o |-> beat_o.first == $past(
      owed_first_q, Latency - 1
  ));

  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      ##(Latency - 1) beat_valid_o |-> beat_o.last == $past(
      owed_last, Latency - 1
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_acq_ring hm_frame_source_sva #(
    .NumAntennas(NumAntennas)
) u_ring_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_ready_o (req_ready_o),
    .cut_valid_i (cut_valid_i),
    .cut_i       (cut_i),
    .req_i       (req_i),
    .beat_valid_o(beat_valid_o),
    .beat_o      (beat_o),
    .desc_valid_o(desc_valid_o),
    .desc_o      (desc_o)
);

bind hm_replay_reader hm_frame_source_sva #(
    .NumAntennas(Build.num_antennas)
) u_reader_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_ready_o (req_ready_o),
    .cut_valid_i (1'b0),
    .cut_i       ('0),
    .req_i       (offer_o),
    .beat_valid_o(beat_valid_o),
    .beat_o      (beat_o),
    .desc_valid_o(desc_valid_o),
    .desc_o      (desc_o)
);
