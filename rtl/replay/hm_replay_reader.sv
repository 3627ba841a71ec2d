// Replay frame reader

module hm_replay_reader
  import hm_pkg::*;
  import hm_replay_pkg::*;
#(
    parameter  hm_build_t   Build         = HmBuildLarge,
    parameter  type         req_t         = hm_frame_req_t,
    parameter  type         beat_t        = hm_frame_beat_t,
    parameter  type         desc_t        = hm_desc_t,
    parameter  type         abort_t       = hm_replay_abort_t,
    localparam int unsigned AddrWidth     = hm_pkg::hm_clog2(Build.replay_depth),
    localparam int unsigned TableWidth    = hm_pkg::hm_clog2(Build.replay_depth / HmReplayMinFrame),
    localparam int unsigned WordWidth     = 2 * HmSampleWidth,
    localparam int unsigned TimeWordWidth = HmTimeWidth + HmMaxAntennas,
    localparam int unsigned TimeoutWidth  = HmReplayTimeoutWidth
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Only the replay fields of an entry are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hm_replay_entries_t                          entries_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [HmReplayEntryWidth-1:0] head_i,
    input  logic               [      TimeoutWidth-1:0] replay_timeout_i,
    output logic                                        release_o,
    output logic                                        offer_valid_o,
    output req_t                                        offer_o,
    input  logic                                        req_valid_i,
    output logic                                        req_ready_o,
    input  req_t                                        req_i,
    output logic                                        time_ren_o,
    output logic               [        TableWidth-1:0] time_raddr_o,
    input  logic               [     TimeWordWidth-1:0] time_rdata_i,
    output logic                                        freq_ren_o,
    output logic               [        TableWidth-1:0] freq_raddr_o,
    input  logic               [       HmFreqWidth-1:0] freq_rdata_i,
    output logic                                        store_ren_o,
    output logic               [         AddrWidth-1:0] store_raddr_o,
    input  logic               [         WordWidth-1:0] store_rdata_i,
    output logic                                        beat_valid_o,
    output beat_t                                       beat_o,
    output logic                                        desc_valid_o,
    output desc_t                                       desc_o,
    output logic                                        abort_valid_o,
    output abort_t                                      abort_o
);

  localparam int unsigned VectorCountWidth = HmMaxFftLog2 + 1;

  // Offer sequence over the frames of the oldest entry
  typedef enum logic [2:0] {
    OfferIdle    = 3'd0,
    OfferStart   = 3'd1,
    OfferFetch   = 3'd2,
    OfferValid   = 3'd3,
    OfferDrain   = 3'd4,
    OfferRelease = 3'd5
  } offer_state_e;

  offer_state_e state_q;
  offer_state_e state_next;
  logic [HmReplayEntryWidth-1:0] entry_q;
  logic [HmFrameIdxWidth-1:0] frame_q;
  logic [AddrWidth-1:0] address_q;
  logic [TableWidth-1:0] table_q;
  logic [TableWidth-1:0] freq_index_q;
  logic [HmFreqWidth-1:0] final_freq_q;
  req_t offer_q;
  logic [TimeoutWidth-1:0] timer_q;
  logic alive_q;
  // Only the replay fields of an entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  hm_replay_entry_t head_record;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the replay fields of an entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  hm_replay_entry_t record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic counting;
  logic expired;
  logic stale;
  logic withdraw;
  logic [HmFrameIdxWidth-1:0] taken_data;

  // Issue stage
  logic active_q;
  logic [AddrWidth-1:0] read_address_q;
  logic [VectorCountWidth-1:0] vectors_left_q;
  logic [HmAntIdxWidth-1:0] slot_q;
  logic [HmAntIdxWidth-1:0] slot_last_q;
  logic [HmMaxAntennas-1:0][HmAntIdxWidth-1:0] order_q;
  logic first_q;
  desc_t desc_q;
  logic issue_last;
  logic [HmMaxAntennas-1:0][HmAntIdxWidth-1:0] order;
  logic [HmAntIdxWidth-1:0] count_minus_one;

  // Select and output stages
  logic select_valid_q;
  logic select_first_q;
  logic select_last_q;
  logic [HmAntIdxWidth-1:0] select_antenna_q;
  logic beat_valid_q;
  beat_t beat_q;
  logic desc_valid_q;
  desc_t desc_out_q;
  logic abort_valid_q;
  abort_t abort_q;

  assign head_record = entries_i[head_i];
  assign record = entries_i[entry_q];

  // Take a request while the issue stage frees up
  assign issue_last = active_q && slot_q == slot_last_q && vectors_left_q == VectorCountWidth'(1);
  assign req_ready_o = alive_q && (!active_q || issue_last);
  assign take = req_valid_i && req_ready_o;

  // Time the replay out while nothing moves
  assign counting = (state_q == OfferStart || state_q == OfferFetch || state_q == OfferValid) &&
      !active_q && !req_valid_i;
  assign stale = record.state == EntryDropped || frame_q > record.limit;
  assign expired = counting && !stale && replay_timeout_i != '0 &&
      timer_q + 1'b1 >= replay_timeout_i;
  assign withdraw = state_q == OfferValid && !req_valid_i && stale;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      OfferIdle: begin
        if (head_record.state == EntryReady) begin
          state_next = OfferStart;
        end else if (head_record.state == EntryDropped) begin
          state_next = OfferRelease;
        end
      end
      OfferStart: state_next = stale ? OfferDrain : OfferFetch;
      OfferFetch: state_next = stale ? OfferDrain : OfferValid;
      OfferValid: begin
        if (take) begin
          state_next = frame_q >= record.limit ? OfferDrain : OfferStart;
        end else if (withdraw) begin
          state_next = OfferDrain;
        end
      end
      OfferDrain: begin
        if (!active_q) begin
          state_next = OfferRelease;
        end
      end
      OfferRelease: state_next = OfferIdle;
      default: state_next = OfferIdle;
    endcase
    if (expired) begin
      state_next = OfferRelease;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OfferIdle;
      entry_q      <= '0;
      frame_q      <= '0;
      address_q    <= '0;
      table_q      <= '0;
      freq_index_q <= '0;
      timer_q      <= '0;
      alive_q      <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      state_q <= state_next;

      // Start the oldest entry at CES1
      if (state_q == OfferIdle) begin
        entry_q      <= head_i;
        frame_q      <= '0;
        address_q    <= AddrWidth'(head_record.base);
        table_q      <= TableWidth'(head_record.table_base);
        freq_index_q <= TableWidth'(head_record.table_base) + TableWidth'(head_record.limit);
      end

      // Step to the next frame when one is taken
      if (take && state_q == OfferValid) begin
        frame_q   <= frame_q + 1'b1;
        address_q <= address_q + AddrWidth'(record.frame_size);
        table_q   <= table_q + 1'b1;
      end

      if (!counting || take) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  assign time_ren_o   = state_q == OfferStart;
  assign time_raddr_o = table_q;
  assign freq_ren_o   = state_q == OfferStart && frame_q == '0;
  assign freq_raddr_o = freq_index_q;
  assign release_o    = state_q == OfferRelease;

  // Build the offer from the table words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q      <= '0;
      final_freq_q <= '0;
    end else if (state_q == OfferFetch) begin
      offer_q.replay <= 1'b1;
      offer_q.first_sample <= time_rdata_i[TimeWordWidth-1:HmMaxAntennas];
      offer_q.prefix_skipped   <= frame_q == '0 ? record.cp_len - HmCpWidth'(HmWindowAdvance) :
          record.cp_len;
      offer_q.fft_log2 <= record.fft_log2;
      offer_q.ant_mask <= record.ant_frame;
      offer_q.desc.replay <= 1'b1;
      offer_q.desc.burst_id <= record.burst_id;
      offer_q.desc.slot <= record.slot;
      offer_q.desc.symbol <= '0;
      offer_q.desc.last_symbol <= frame_q == record.final_frame;
      offer_q.desc.emit <= 1'b1;
      offer_q.desc.aborted <= 1'b0;
      offer_q.desc.fallback <= 1'b0;
      offer_q.desc.ant_frame <= record.ant_frame;
      offer_q.desc.ant_use <= time_rdata_i[HmMaxAntennas-1:0];
      offer_q.desc.exponent <= '0;
      offer_q.desc.first_time <= time_rdata_i[TimeWordWidth-1:HmMaxAntennas];
      if (frame_q == '0) begin
        offer_q.desc.kind <= HmFrameCes1;
      end else if (frame_q == HmFrameIdxWidth'(1)) begin
        offer_q.desc.kind <= HmFrameCes2;
      end else begin
        offer_q.desc.kind   <= HmFrameData;
        offer_q.desc.symbol <= HmSymIdxWidth'(frame_q - HmFrameIdxWidth'(2));
      end
      if (frame_q == '0) begin
        offer_q.desc.freq <= freq_rdata_i;
        final_freq_q      <= freq_rdata_i;
      end else begin
        offer_q.desc.freq <= final_freq_q;
      end
    end
  end

  assign offer_valid_o = state_q == OfferValid;
  assign offer_o = offer_q;

  // Report a timed-out replay
  assign taken_data = frame_q > HmFrameIdxWidth'(2) ? frame_q - HmFrameIdxWidth'(2) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_q       <= '0;
    end else begin
      abort_valid_q <= expired;
      if (expired) begin
        abort_q.burst_id   <= record.burst_id;
        abort_q.slot       <= record.slot;
        abort_q.none_valid <= taken_data == '0;
        abort_q.last_valid <= taken_data == '0 ? '0 : HmSymIdxWidth'(taken_data - 1'b1);
        abort_q.dropped    <= HmSymCountWidth'(record.limit - HmFrameIdxWidth'(1) - taken_data);
      end
    end
  end

  // List the frame's antennas in ascending order
  always_comb begin
    order = '0;
    count_minus_one = '0;
    for (int unsigned a = 0, k = 0; a < HmMaxAntennas; a++) begin
      if (offer_q.ant_mask[a]) begin
        order[k] = HmAntIdxWidth'(a);
        count_minus_one = HmAntIdxWidth'(k);
        k++;
      end
    end
  end

  // Issue one store read per clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      read_address_q <= '0;
      vectors_left_q <= '0;
      slot_q         <= '0;
      slot_last_q    <= '0;
      order_q        <= '0;
      first_q        <= 1'b0;
      desc_q         <= '0;
    end else begin
      if (take) begin
        active_q       <= 1'b1;
        read_address_q <= address_q;
        vectors_left_q <= VectorCountWidth'(1) << offer_q.fft_log2;
        slot_q         <= '0;
        slot_last_q    <= count_minus_one;
        order_q        <= order;
        first_q        <= 1'b1;
        desc_q         <= offer_q.desc;
      end else if (active_q) begin
        first_q        <= 1'b0;
        read_address_q <= read_address_q + 1'b1;
        if (slot_q == slot_last_q) begin
          slot_q         <= '0;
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

  assign store_ren_o   = active_q;
  assign store_raddr_o = read_address_q;

  // Carry the beat's place beside the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q   <= 1'b0;
      select_first_q   <= 1'b0;
      select_last_q    <= 1'b0;
      select_antenna_q <= '0;
    end else begin
      select_valid_q   <= active_q;
      select_first_q   <= active_q && first_q;
      select_last_q    <= issue_last;
      select_antenna_q <= order_q[slot_q];
    end
  end

  // Register the store word straight into the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
      desc_valid_q <= 1'b0;
      desc_out_q   <= '0;
    end else begin
      beat_valid_q <= select_valid_q;
      desc_valid_q <= select_valid_q && select_first_q;
      if (select_valid_q) begin
        beat_q.first   <= select_first_q;
        beat_q.last    <= select_last_q;
        beat_q.antenna <= select_antenna_q;
        beat_q.re      <= store_rdata_i[WordWidth-1:HmSampleWidth];
        beat_q.im      <= store_rdata_i[HmSampleWidth-1:0];
      end
      if (select_valid_q && select_first_q) begin
        desc_out_q <= desc_q;
      end
    end
  end

  assign beat_valid_o  = beat_valid_q;
  assign beat_o        = beat_q;
  assign desc_valid_o  = desc_valid_q;
  assign desc_o        = desc_out_q;
  assign abort_valid_o = abort_valid_q;
  assign abort_o       = abort_q;

`ifndef SYNTHESIS
  // Enable the checks from the first edge after reset. The flag is set up by
  // its declaration because the first evaluation samples the power-up state.
  /* verilator lint_off PROCASSINIT */
  logic checks_on_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  // Request handshake
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i));
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      req_valid_i |-> !$isunknown(req_i));
  // A request copies the offer
  a_req_is_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      req_valid_i |-> offer_valid_o && req_i == offer_o);
  // The offer holds while a request waits
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      req_valid_i && !req_ready_o |=> offer_valid_o && $stable(offer_o));
  // No port accepts a request in reset or in its first clock after
  a_ready_after_reset :
  assert property (@(posedge clk_i) !alive_q |-> !req_ready_o);
  // Beats come in unbroken frames
  a_beats_unbroken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      beat_valid_o && !beat_o.last |=> beat_valid_o && !beat_o.first);
  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      desc_valid_o == (beat_valid_o && beat_o.first));
  // The replayed entry is held until its release
  a_entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      state_q != OfferIdle |-> entry_q == head_i && record.state != EntryFree);
  a_release_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      release_o |-> !active_q);
  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      abort_valid_o |=> !abort_valid_o);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
