// FFT combining set at the last sample

module hm_fft_drops
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type burst_t = hm_burst_t,
    parameter type cut_t = hm_cut_t,
    parameter type req_t = hm_frame_req_t,
    parameter type desc_t = hm_desc_t
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  hm_cfg_slots_t                                      cfg_slots_i,
    input  logic                                               burst_valid_i,
    // Only the identity of a burst is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_t                                             burst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               cut_valid_i,
    // Only the context, identity and empty flag of a cut are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cut_t                                               cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               req_valid_i,
    // Only the context and identity of a request are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                                               req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [HmMaxAntennas-1:0]                  drop_i,
    input  logic          [HmMaxAntennas-1:0][HmTimeWidth-1:0] drop_time_i,
    input  logic          [HmMaxAntennas-1:0]                  drop_whole_i,
    input  logic                                               desc_valid_i,
    // Only the identity, position and antenna sets of a frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                                              desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               push_i,
    output logic          [HmMaxAntennas-1:0]                  use_o
);

  // A record is kept for every burst waiting in the scheduler, for the burst of the last live
  // frame and for one started burst whose first frame has not reached the transform, so
  // HmMaxOpenBursts + 3 records are live at most (one more for a cut burst being removed).
  // Burst ids cannot index the records, because a removed newest burst lets the waiting ids
  // spread without limit.
  localparam int unsigned NumRecords = 2 * HmMaxOpenBursts;
  localparam int unsigned SpareRecords = 3;
  localparam int unsigned RecordWidth = hm_clog2(NumRecords);
  localparam logic [HmMaxAntennas-1:0] BuildAntennas =
      HmMaxAntennas'((1 << Build.num_antennas) - 1);

  typedef logic [HmTimeWidth-1:0] time_t;
  typedef logic [NumRecords-1:0] records_t;
  typedef logic [RecordWidth-1:0] index_t;

  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmMaxAntennas-1:0] dropped;
    logic [HmMaxAntennas-1:0] whole;
    logic [HmMaxAntennas-1:0][HmTimeWidth-1:0] drop_time;
  } record_t;

  record_t [NumRecords-1:0] record_q;
  records_t valid_q;
  records_t started_q;
  records_t [NumRecords-1:0] older_q;
  index_t newest_q;
  logic newest_valid_q;
  records_t cut_match_q;

  logic live_desc;
  logic live_req;
  logic cut_empty;
  records_t free;
  records_t admit_match;
  records_t frame_match;
  records_t req_match;
  records_t cut_match;
  records_t passed;
  records_t removed;
  records_t reused;
  index_t admit_index;
  index_t frame_index;

  // Frame entering the transform
  logic frame_replay_q;
  logic frame_found_q;
  index_t frame_record_q;
  logic [HmBurstIdWidth-1:0] frame_burst_q;
  logic [HmMaxAntennas-1:0] frame_lanes_q;
  logic [HmMaxAntennas-1:0] frame_use_q;
  time_t frame_last_q;
  logic [HmMaxFftLog2:0] size;
  record_t frame_record;
  logic [HmMaxAntennas-1:0] hit_q;
  logic [HmMaxAntennas-1:0] amended;

  // Vector a lies before vector b, within half the time index range
  function automatic logic time_before(input time_t a, input time_t b);
    time_t difference;
    difference = a - b;
    return difference[HmTimeWidth-1];
  endfunction

  // Index of the single set bit of a one-hot vector
  function automatic index_t encode(input records_t one_hot);
    index_t index;
    index = '0;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if (one_hot[r]) begin
        index = index | RecordWidth'(r);
      end
    end
    return index;
  endfunction

  // Classify the events
  assign live_desc = desc_valid_i && !desc_i.replay;
  assign live_req  = req_valid_i && !req_i.replay;
  assign cut_empty = cut_valid_i && !cut_i.replay && cut_i.none_valid;

  // Compare every record with the burst ids in flight
  always_comb begin
    for (int unsigned r = 0; r < NumRecords; r++) begin
      frame_match[r] = live_desc && valid_q[r] && record_q[r].burst_id == desc_i.burst_id;
      req_match[r]   = live_req && valid_q[r] && record_q[r].burst_id == req_i.desc.burst_id;
      cut_match[r]   = cut_empty && valid_q[r] && record_q[r].burst_id == cut_i.burst_id;
      reused[r]      = burst_valid_i && valid_q[r] && record_q[r].burst_id == burst_i.burst_id;
    end
  end

  // Pick the lowest free record for an admission
  assign free = ~valid_q;
  assign admit_match = free & (~free + 1'b1);
  assign admit_index = encode(admit_match);

  // Free every record admitted before the burst of a live frame entering the transform
  // Live frames enter in admission order, so every frame of an older burst has had its set
  // taken by then.
  always_comb begin
    passed = '0;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if (frame_match[r]) begin
        passed = passed | older_q[r];
      end
    end
  end

  // Free the record of a burst cut with none valid before any frame of it was requested
  // The decision waits one clock, because a request raised in the clock of the cut is
  // still taken after it. No request of the burst is raised later.
  assign removed = cut_match_q & valid_q & ~started_q & ~req_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      started_q   <= '0;
      older_q     <= '0;
      cut_match_q <= '0;
    end else begin
      // An admission also frees an earlier record of its id, long finished because burst ids
      // count admissions
      valid_q     <= valid_q & ~passed & ~removed & ~reused;
      started_q   <= started_q | req_match;
      cut_match_q <= cut_match;

      // Place a new record behind every live one
      if (burst_valid_i) begin
        valid_q[admit_index]   <= 1'b1;
        started_q[admit_index] <= 1'b0;
        older_q[admit_index]   <= valid_q;
        for (int unsigned r = 0; r < NumRecords; r++) begin
          older_q[r][admit_index] <= 1'b0;
        end
      end
    end
  end

  // Fill a record at admission and keep adding the drops of the burst admitted last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q       <= '0;
      newest_q       <= '0;
      newest_valid_q <= 1'b0;
    end else if (burst_valid_i) begin
      newest_q                        <= admit_index;
      newest_valid_q                  <= 1'b1;
      record_q[admit_index].burst_id  <= burst_i.burst_id;
      record_q[admit_index].dropped   <= drop_i & BuildAntennas;
      record_q[admit_index].whole     <= drop_i & drop_whole_i & BuildAntennas;
      record_q[admit_index].drop_time <= drop_time_i;
    end else if (newest_valid_q) begin
      // Only the first drop of an antenna counts, and a drop raised after admission has a
      // vector of its own even when hm_ingress marks it whole for a later candidate.
      for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
        if (drop_i[a] && BuildAntennas[a] && !record_q[newest_q].dropped[a]) begin
          record_q[newest_q].dropped[a]   <= 1'b1;
          record_q[newest_q].drop_time[a] <= drop_time_i[a];
        end
      end
    end
  end

  // Note the frame's record and last vector at its first beat
  assign size = (HmMaxFftLog2 + 1)'(1) << cfg_slots_i[desc_i.slot].fft_log2;
  assign frame_index = encode(frame_match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_replay_q <= 1'b1;
      frame_found_q  <= 1'b0;
      frame_record_q <= '0;
      frame_burst_q  <= '0;
      frame_lanes_q  <= '0;
      frame_use_q    <= '0;
      frame_last_q   <= '0;
    end else if (desc_valid_i) begin
      frame_replay_q <= desc_i.replay;
      frame_found_q  <= frame_match != '0;
      frame_record_q <= frame_index;
      frame_burst_q  <= desc_i.burst_id;
      frame_lanes_q  <= desc_i.ant_frame;
      frame_use_q    <= desc_i.ant_use;
      frame_last_q   <= desc_i.first_time + HmTimeWidth'(size) - 1'b1;
    end
  end

  // Compare every drop vector with the frame's last vector
  assign frame_record = record_q[frame_record_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
        hit_q[a] <= frame_found_q && frame_record.dropped[a] &&
            (frame_record.whole[a] || !time_before(frame_last_q, frame_record.drop_time[a]));
      end
    end
  end

  // Keep the requested set when no antenna would be left
  assign amended = frame_lanes_q & ~hit_q;
  assign use_o   = (frame_replay_q || amended == '0) ? frame_use_q : amended;

  // Wrap the record indices as a power of two
  if (NumRecords != (1 << RecordWidth)) begin : g_record_wrap
    $error("hm_fft_drops needs a power-of-two number of records");
  end

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Live records stay within the bound above, so every admission finds a free one
  a_record_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'($countones(
      valid_q
  )) <= HmMaxOpenBursts + SpareRecords + 1);
  a_record_room :
  assert property (@(posedge clk_i) disable iff (checks_off) burst_valid_i |-> free != '0);

  // A live frame finds the record of its burst, which holds until the set is taken
  a_record_found :
  assert property (@(posedge clk_i) disable iff (checks_off) live_desc |-> $onehot(frame_match));
  a_record_current :
  assert property (@(posedge clk_i) disable iff (checks_off)
      push_i && !frame_replay_q |->
      frame_found_q && valid_q[frame_record_q] && frame_record.burst_id == frame_burst_q);

  // Requests and cuts name one record at most
  a_request_single :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(req_match));
  a_cut_single :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(cut_match));

  // Every drop at or before a frame's last vector is known before the set is taken
  logic   done_valid_q;
  index_t done_record_q;
  time_t  done_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      done_record_q <= '0;
      done_last_q   <= '0;
    end else if (burst_valid_i && admit_index == done_record_q) begin
      done_valid_q <= 1'b0;
    end else if (push_i && !frame_replay_q) begin
      done_valid_q  <= 1'b1;
      done_record_q <= frame_record_q;
      done_last_q   <= frame_last_q;
    end
  end

  for (genvar a = 0; a < HmMaxAntennas; a++) begin : g_check
    a_drop_in_time :
    assert property (@(posedge clk_i) disable iff (checks_off)
        done_valid_q && !burst_valid_i && newest_valid_q && newest_q == done_record_q &&
        drop_i[a] && BuildAntennas[a] && !record_q[newest_q].dropped[a] |->
        time_before(
        done_last_q, drop_time_i[a]
    ));
  end

  // The set is taken no sooner than two clocks after the frame's first beat
  a_set_settled :
  assert property (@(posedge clk_i) disable iff (checks_off) push_i |-> !$past(
      desc_valid_i
  ) && !$past(
      desc_valid_i, 2
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
