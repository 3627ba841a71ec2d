// Frame request progress harness

module hm_ring_formal
  import hm_pkg::*;
#(
    localparam hm_build_t Build = HmBuildSmall,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned Latency = 3,
    localparam int unsigned BeatWidth = HmMaxFftLog2 + HmAntIdxWidth + 1
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          sample_valid_i,
    input hm_sample_t    sample_i,
    input logic          req_valid_i,
    input hm_frame_req_t req_i,
    input logic          cut_valid_i,
    input hm_cut_t       cut_i
);

  logic req_ready;
  logic beat_valid;
  hm_frame_beat_t beat;
  logic desc_valid;
  hm_desc_t desc;

  hm_acq_ring #(
      .Build(Build)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sample_valid_i (sample_valid_i),
      .sample_i       (sample_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req_i),
      .cut_valid_i    (cut_valid_i),
      .cut_i          (cut_i),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .desc_valid_o   (desc_valid),
      .desc_o         (desc),
      .overflow_o     (),
      .overflow_desc_o(),
      .now_time_o     (),
      .now_valid_o    ()
  );

  // Reset in the first cycle only. The flag starts from its declared value, which the solver
  // takes as the initial state.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Hold a waiting request and keep it legal
  logic waiting_q;
  hm_frame_req_t waiting_req_q;

  always_ff @(posedge clk_i) begin
    waiting_q <= rst_ni && req_valid_i && !req_ready;
    waiting_req_q <= req_i;
  end

  always_comb begin
    if (rst_ni && waiting_q) begin
      assume (req_valid_i && req_i == waiting_req_q);
    end
    if (req_valid_i) begin
      assume (req_i.ant_mask[NumAntennas-1:0] != '0 && req_i.ant_mask[HmMaxAntennas-1:NumAntennas] == '0);
      assume (req_i.fft_log2 >= HmFftLog2Width'(HmMinFftLog2)
          && req_i.fft_log2 <= HmFftLog2Width'(Build.fft_max_log2));
    end
  end

  // Beats owed by a granted request
  logic grant;
  logic [BeatWidth-1:0] lanes;
  logic [BeatWidth-1:0] beats;

  assign grant = req_valid_i && req_ready;

  always_comb begin
    lanes = '0;
    for (int a = 0; a < NumAntennas; a++) begin
      lanes = lanes + BeatWidth'(req_i.ant_mask[a]);
    end
  end

  assign beats = lanes << req_i.fft_log2;

  // Keep the last live cut until a request of another burst is taken
  logic cut_held_q;
  hm_cut_t cut_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cut_held_q <= 1'b0;
      cut_q <= '0;
    end else if (cut_valid_i && !cut_i.replay) begin
      cut_held_q <= 1'b1;
      cut_q <= cut_i;
    end else if (grant && req_i.desc.burst_id != cut_q.burst_id) begin
      cut_held_q <= 1'b0;
    end
  end

  // Model the beats leaving the issue stage, one per clock from the clock after the grant
  logic [BeatWidth-1:0] issue_count_q;
  logic [BeatWidth-1:0] issue_lanes_q;
  logic issue_first_q;
  hm_desc_t issue_desc_q;
  logic issue_valid;
  logic issue_last;
  logic issue_stop;
  logic alive_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_count_q <= '0;
      issue_first_q <= 1'b0;
    end else begin
      issue_count_q <= grant ? beats : (issue_valid && !issue_stop ? issue_count_q - 1'b1 : '0);
      issue_first_q <= grant;
    end
    if (grant) begin
      issue_desc_q  <= req_i.desc;
      issue_lanes_q <= lanes;
    end
    alive_q <= rst_ni;
  end

  assign issue_valid = issue_count_q != '0;
  assign issue_last = issue_count_q == BeatWidth'(1);

  // Stop a live data frame beyond the kept cut, or the CES2 frame of a burst cut with none
  // valid, while its last vector is still unread
  assign issue_stop = issue_valid && cut_held_q && !issue_desc_q.replay
      && issue_desc_q.burst_id == cut_q.burst_id
      && ((issue_desc_q.kind == HmFrameData
      && (cut_q.none_valid || issue_desc_q.symbol > cut_q.last_valid))
      || (issue_desc_q.kind == HmFrameCes2 && cut_q.none_valid))
      && issue_count_q > issue_lanes_q;

  // Delay the model by the two stages to the port
  logic [Latency-2:0] model_valid_q;
  logic [Latency-2:0] model_first_q;
  logic [Latency-2:0] model_last_q;
  hm_desc_t [Latency-2:0] model_desc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_valid_q <= '0;
      model_first_q <= '0;
      model_last_q  <= '0;
    end else begin
      model_valid_q <= {model_valid_q[Latency-3:0], issue_valid};
      model_first_q <= {model_first_q[Latency-3:0], issue_valid && issue_first_q};
      model_last_q  <= {model_last_q[Latency-3:0], issue_last};
    end
    model_desc_q <= {model_desc_q[Latency-3:0], issue_desc_q};
  end

  // Answer a grant with its descriptor and first beat three clocks later
  a_answer :
  assert property (@(posedge clk_i) !rst_ni || desc_valid == model_first_q[Latency-2]);

  a_answer_desc :
  assert property (@(posedge clk_i) !rst_ni || !desc_valid || desc == model_desc_q[Latency-2]);

  // Take the next request only after the last beat's read or a stop
  a_ready :
  assert property (@(posedge clk_i) !rst_ni
      || req_ready == (alive_q && (!issue_valid || issue_last)));

  // Send the owed beats back to back, the last one flagged, or end a stopped frame unflagged
  a_beats_due :
  assert property (@(posedge clk_i) !rst_ni || beat_valid == model_valid_q[Latency-2]);

  a_beat_first :
  assert property (@(posedge clk_i) !rst_ni || !beat_valid
      || beat.first == model_first_q[Latency-2]);

  a_beat_last :
  assert property (@(posedge clk_i) !rst_ni || !beat_valid || beat.last == model_last_q[Latency-2]);

  // Issue stage state behind the checks above
  logic [BeatWidth-1:0] vectors_done;
  logic [BeatWidth-1:0] remaining;

  assign vectors_done = BeatWidth'(u_dut.vectors_left_q) - 1'b1;
  assign remaining = ((u_dut.slot_last_q == '0) ? vectors_done : vectors_done << 1)
      + BeatWidth'(u_dut.slot_last_q) - BeatWidth'(u_dut.slot_q) + 1'b1;

  a_cut_kept :
  assert property (@(posedge clk_i) !rst_ni
      || (u_dut.cut_held_q == cut_held_q && u_dut.cut_burst_q == cut_q.burst_id
      && u_dut.cut_last_valid_q == cut_q.last_valid && u_dut.cut_none_valid_q == cut_q.none_valid));

  a_issue_active :
  assert property (@(posedge clk_i) !rst_ni || u_dut.active_q == issue_valid);

  a_issue_count :
  assert property (@(posedge clk_i) !rst_ni || !issue_valid
      || (issue_count_q == remaining && u_dut.vectors_left_q != '0
      && u_dut.slot_q <= u_dut.slot_last_q && u_dut.slot_last_q <= 2'd1
      && u_dut.first_q == issue_first_q && u_dut.desc_q == issue_desc_q
      && issue_lanes_q == BeatWidth'(u_dut.slot_last_q) + 1'b1));

  a_issue_limit :
  assert property (@(posedge clk_i) !rst_ni
      || 32'(u_dut.vectors_left_q) <= (1 << Build.fft_max_log2));

  a_select :
  assert property (@(posedge clk_i) !rst_ni
      || (u_dut.select_valid_q == model_valid_q[0]
      && (!model_valid_q[0] || (u_dut.select_first_q == model_first_q[0]
      && u_dut.select_last_q == model_last_q[0]))));

  a_desc_hold :
  assert property (@(posedge clk_i) !rst_ni || !model_first_q[0]
      || (u_dut.desc_q == model_desc_q[0] && issue_desc_q == model_desc_q[0]
      && !issue_first_q));

  a_output :
  assert property (@(posedge clk_i) !rst_ni || !model_valid_q[Latency-2] || !model_first_q[Latency-2]
      || u_dut.desc_out_q == model_desc_q[Latency-2]);

endmodule
