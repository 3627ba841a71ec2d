// Input ring and frame reader

module hm_acq_ring
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         sample_t    = hm_sample_t,
    parameter  type         req_t       = hm_frame_req_t,
    parameter  type         beat_t      = hm_frame_beat_t,
    parameter  type         desc_t      = hm_desc_t,
    parameter  type         cut_t       = hm_cut_t,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sample_valid_i,
    // The sample flags are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  sample_t                   sample_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  req_t                      req_i,
    input  logic                      cut_valid_i,
    input  cut_t                      cut_i,
    output logic                      beat_valid_o,
    output beat_t                     beat_o,
    output logic                      desc_valid_o,
    output desc_t                     desc_o,
    output logic                      overflow_o,
    output desc_t                     overflow_desc_o,
    output logic    [HmTimeWidth-1:0] now_time_o,
    output logic                      now_valid_o
);

  localparam int unsigned Depth = Build.ring_depth;
  localparam int unsigned AddrWidth = hm_pkg::hm_clog2(Depth);
  localparam int unsigned FillWidth = AddrWidth + 1;
  localparam int unsigned ComponentWidth = 2 * HmSampleWidth;
  localparam int unsigned VectorWidth = NumAntennas * ComponentWidth;
  localparam int unsigned VectorCountWidth = HmMaxFftLog2 + 1;
  localparam logic [FillWidth-1:0] FillFull = FillWidth'(Depth);

  logic [NumAntennas-1:0][ComponentWidth-1:0] vector_q;
  logic [NumAntennas-1:0][ComponentWidth-1:0] vector_next;
  logic vector_done;
  logic [HmTimeWidth-1:0] now_time_q;
  logic [FillWidth-1:0] fill_q;
  logic alive_q;

  // Issue stage
  logic active_q;
  logic [HmTimeWidth-1:0] time_q;
  logic [VectorCountWidth-1:0] vectors_left_q;
  logic [HmAntIdxWidth-1:0] slot_q;
  logic [HmAntIdxWidth-1:0] slot_last_q;
  logic [HmMaxAntennas-1:0][HmAntIdxWidth-1:0] order_q;
  logic first_q;
  logic overflowed_q;
  desc_t desc_q;
  logic issue_last;
  logic accept;
  logic read_vector;
  logic [HmTimeWidth-1:0] age;
  logic present;
  logic [HmMaxAntennas-1:0][HmAntIdxWidth-1:0] order;
  logic [HmAntIdxWidth-1:0] count_minus_one;

  // Last live cut, kept until a frame of another burst is accepted
  logic cut_held_q;
  logic [HmBurstIdWidth-1:0] cut_burst_q;
  logic [HmSymIdxWidth-1:0] cut_last_valid_q;
  logic cut_none_valid_q;
  logic beyond_cut;
  logic drop;

  // Select stage
  logic select_valid_q;
  logic select_first_q;
  logic select_last_q;
  logic select_absent_q;
  logic select_overflow_q;
  logic [HmAntIdxWidth-1:0] select_antenna_q;
  logic [VectorWidth-1:0] read_data;
  logic [ComponentWidth-1:0] sample_data;

  // Output stage
  logic beat_valid_q;
  beat_t beat_q;
  logic desc_valid_q;
  desc_t desc_out_q;
  logic overflow_q;
  desc_t overflow_desc_q;

  // Collect and write one vector
  always_comb begin
    vector_next = vector_q;
    vector_next[sample_i.antenna] = {sample_i.re, sample_i.im};
  end

  assign vector_done = sample_valid_i && sample_i.vector_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_q   <= '0;
      now_time_q <= '0;
      fill_q     <= '0;
      alive_q    <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (vector_done) begin
        vector_q   <= '0;
        now_time_q <= sample_i.time_index;
        if (fill_q != FillFull) begin
          fill_q <= fill_q + 1'b1;
        end
      end else if (sample_valid_i) begin
        vector_q <= vector_next;
      end
    end
  end

  // List the masked antennas in ascending order
  always_comb begin
    order = '0;
    count_minus_one = '0;
    for (int unsigned a = 0, k = 0; a < HmMaxAntennas; a++) begin
      if (req_i.ant_mask[a] && a < NumAntennas) begin
        order[k] = HmAntIdxWidth'(a);
        count_minus_one = HmAntIdxWidth'(k);
        k++;
      end
    end
  end

  assign issue_last  = active_q && slot_q == slot_last_q && vectors_left_q == VectorCountWidth'(1);
  assign req_ready_o = alive_q && (!active_q || issue_last);
  assign accept      = req_valid_i && req_ready_o;
  assign read_vector = active_q && slot_q == '0;

  // Keep the last live cut
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_held_q       <= 1'b0;
      cut_burst_q      <= '0;
      cut_last_valid_q <= '0;
      cut_none_valid_q <= 1'b0;
    end else if (cut_valid_i && !cut_i.replay) begin
      cut_held_q       <= 1'b1;
      cut_burst_q      <= cut_i.burst_id;
      cut_last_valid_q <= cut_i.last_valid;
      cut_none_valid_q <= cut_i.none_valid;
    end else if (accept && req_i.desc.burst_id != cut_burst_q) begin
      cut_held_q <= 1'b0;
    end
  end

  // Stop reading a data frame beyond the cut, stored, fallback or not, and the CES2
  // frame of a burst cut with none valid. CES1 is read whole, because the scheduler
  // counts it on its way to hm_chest until its descriptor leaves the transform. The
  // last vector is always read, because the transform can drop a frame only while
  // its last stage has not started, which needs at least one whole vector unread.
  assign beyond_cut = (desc_q.kind == HmFrameData) ?
      (cut_none_valid_q || desc_q.symbol > cut_last_valid_q) :
      (desc_q.kind == HmFrameCes2 && cut_none_valid_q);
  assign drop = active_q && cut_held_q && !desc_q.replay && (desc_q.burst_id == cut_burst_q) &&
      beyond_cut && (vectors_left_q > VectorCountWidth'(1));

  // Check the vector against the writes
  assign age = now_time_q - time_q;
  assign present = !age[HmTimeWidth-1] && (HmTimeWidth'(fill_q) > age);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      time_q         <= '0;
      vectors_left_q <= '0;
      slot_q         <= '0;
      slot_last_q    <= '0;
      order_q        <= '0;
      first_q        <= 1'b0;
      overflowed_q   <= 1'b0;
      desc_q         <= '0;
    end else begin
      if (accept) begin
        active_q       <= 1'b1;
        time_q         <= req_i.first_sample;
        vectors_left_q <= VectorCountWidth'(1) << req_i.fft_log2;
        slot_q         <= '0;
        slot_last_q    <= count_minus_one;
        order_q        <= order;
        first_q        <= 1'b1;
        overflowed_q   <= 1'b0;
        desc_q         <= req_i.desc;
      end else if (drop) begin
        active_q <= 1'b0;
        first_q  <= 1'b0;
      end else if (active_q) begin
        first_q <= 1'b0;
        if (read_vector && !present) begin
          overflowed_q <= 1'b1;
        end
        if (slot_q == slot_last_q) begin
          slot_q         <= '0;
          time_q         <= time_q + 1'b1;
          vectors_left_q <= vectors_left_q - 1'b1;
          if (vectors_left_q == VectorCountWidth'(1)) begin
            active_q <= 1'b0;
          end
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  hm_ram_1r1w #(
      .Depth(Depth),
      .Width(VectorWidth)
  ) u_ring (
      .clk_i  (clk_i),
      .wen_i  (vector_done),
      .waddr_i(sample_i.time_index[AddrWidth-1:0]),
      .wdata_i(vector_next),
      .ren_i  (read_vector),
      .raddr_i(time_q[AddrWidth-1:0]),
      .rdata_o(read_data)
  );

  // Pick the beat's antenna from the vector just read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q    <= 1'b0;
      select_first_q    <= 1'b0;
      select_last_q     <= 1'b0;
      select_absent_q   <= 1'b0;
      select_overflow_q <= 1'b0;
      select_antenna_q  <= '0;
    end else begin
      select_valid_q    <= active_q;
      select_first_q    <= first_q;
      select_last_q     <= issue_last;
      select_antenna_q  <= order_q[slot_q];
      select_overflow_q <= read_vector && !present && !overflowed_q;
      if (read_vector) begin
        select_absent_q <= !present;
      end
    end
  end

  assign sample_data = select_absent_q ? '0 :
      read_data[select_antenna_q*ComponentWidth+:ComponentWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q    <= 1'b0;
      beat_q          <= '0;
      desc_valid_q    <= 1'b0;
      desc_out_q      <= '0;
      overflow_q      <= 1'b0;
      overflow_desc_q <= '0;
    end else begin
      beat_valid_q <= select_valid_q;
      desc_valid_q <= select_valid_q && select_first_q;
      overflow_q   <= select_overflow_q;
      if (select_valid_q) begin
        beat_q.first   <= select_first_q;
        beat_q.last    <= select_last_q;
        beat_q.antenna <= select_antenna_q;
        beat_q.re      <= sample_data[ComponentWidth-1:HmSampleWidth];
        beat_q.im      <= sample_data[HmSampleWidth-1:0];
      end
      if (select_valid_q && select_first_q) begin
        desc_out_q <= desc_q;
      end
      // Take the descriptor from the output stage once the frame's first beat has passed it,
      // because desc_q already holds the next frame when that frame was accepted with the read
      if (select_overflow_q) begin
        overflow_desc_q <= select_first_q ? desc_q : desc_out_q;
      end
    end
  end

  assign beat_valid_o    = beat_valid_q;
  assign beat_o          = beat_q;
  assign desc_valid_o    = desc_valid_q;
  assign desc_o          = desc_out_q;
  assign overflow_o      = overflow_q;
  assign overflow_desc_o = overflow_desc_q;
  assign now_time_o      = now_time_q;
  assign now_valid_o     = fill_q != '0;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Request handshake. A request raised in reset can be withdrawn in the
  // first clock after it, because ready is low there by rule.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) $past(
      rst_ni
  ) && req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_req_known :
  assert property (@(posedge clk_i) disable iff (checks_off) req_valid_i |-> !$isunknown(req_i));
  a_req_mask :
  assert property (@(posedge clk_i) disable iff (checks_off) req_valid_i |->
      req_i.ant_mask != '0 && (32'(req_i.ant_mask) >> NumAntennas) == 0);
  a_req_size :
  assert property (@(posedge clk_i) disable iff (checks_off) req_valid_i |->
      32'(req_i.fft_log2) >= HmMinFftLog2 && 32'(req_i.fft_log2) <= Build.fft_max_log2);
  // No port accepts a request in reset or in its first clock after
  a_ready_after_reset :
  assert property (@(posedge clk_i) !alive_q |-> !req_ready_o);
  a_fill_range :
  assert property (@(posedge clk_i) disable iff (checks_off) fill_q <= FillFull);
  // Beats come in unbroken frames, except a frame dropped by a cut
  a_beats_unbroken :
  assert property (@(posedge clk_i) disable iff (checks_off) beat_valid_o && !beat_o.last && !$past(
      drop, 2
  ) |=> beat_valid_o && !beat_o.first);
  // A dropped frame leaves a clock without a beat before the next frame
  a_drop_gap :
  assert property (@(posedge clk_i) disable iff (checks_off) beat_valid_o && !beat_o.last |=>
      !(beat_valid_o && beat_o.first));
  a_drop_owed :
  assert property (@(posedge clk_i) disable iff (checks_off) drop |-> !accept && !issue_last);
  a_drop_not_ces1 :
  assert property (@(posedge clk_i) disable iff (checks_off) drop |-> desc_q.kind != HmFrameCes1);
  // The overflow names the frame whose beat leaves with it
  a_overflow_desc :
  assert property (@(posedge clk_i) disable iff (checks_off) overflow_o |->
      beat_valid_o && overflow_desc_o == desc_o);
  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (checks_off) desc_valid_o == (beat_valid_o &&
      beat_o.first));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
