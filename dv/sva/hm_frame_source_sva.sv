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
    input logic           drop_i,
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

  // Count the beats owed from the clock after each grant
  logic [BeatWidth-1:0] owed_q;
  logic owed_first_q;
  logic owed_valid;
  logic owed_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_first_q <= 1'b0;
    end else begin
      owed_q <= grant ? beats : (owed_valid && !drop_i ? owed_q - 1'b1 : '0);
      owed_first_q <= grant;
    end
  end

  assign owed_valid = owed_q != '0;
  assign owed_last  = owed_q == BeatWidth'(1);

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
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
    .drop_i      (drop),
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
    .drop_i      (1'b0),
    .req_i       (offer_o),
    .beat_valid_o(beat_valid_o),
    .beat_o      (beat_o),
    .desc_valid_o(desc_valid_o),
    .desc_o      (desc_o)
);
