// FFT combining set at the last sample

module hm_fft_drops
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type burst_t = hm_burst_t,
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

  // Four records cover every burst with a frame between its request and the transform, because
  // burst ids count admissions and the scheduler holds at most two bursts.
  localparam int unsigned NumRecords = 4;
  localparam int unsigned RecordWidth = 2;
  localparam logic [HmMaxAntennas-1:0] BuildAntennas =
      HmMaxAntennas'((1 << Build.num_antennas) - 1);

  typedef logic [HmTimeWidth-1:0] time_t;

  typedef struct packed {
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmMaxAntennas-1:0] dropped;
    logic [HmMaxAntennas-1:0] whole;
    logic [HmMaxAntennas-1:0][HmTimeWidth-1:0] drop_time;
  } record_t;

  record_t [NumRecords-1:0] record_q;
  logic [RecordWidth-1:0] newest_q;
  logic newest_valid_q;
  logic [RecordWidth-1:0] admit_index;

  // Frame entering the transform
  logic frame_replay_q;
  logic [RecordWidth-1:0] frame_record_q;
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

  // Fill a record at admission and keep adding the drops of the burst admitted last
  assign admit_index = RecordWidth'(burst_i.burst_id);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_replay_q <= 1'b1;
      frame_record_q <= '0;
      frame_burst_q  <= '0;
      frame_lanes_q  <= '0;
      frame_use_q    <= '0;
      frame_last_q   <= '0;
    end else if (desc_valid_i) begin
      frame_replay_q <= desc_i.replay;
      frame_record_q <= RecordWidth'(desc_i.burst_id);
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
        hit_q[a] <= frame_record.dropped[a] &&
            (frame_record.whole[a] || !time_before(frame_last_q, frame_record.drop_time[a]));
      end
    end
  end

  // Keep the requested set when no antenna would be left
  assign amended = frame_lanes_q & ~hit_q;
  assign use_o   = (frame_replay_q || amended == '0) ? frame_use_q : amended;

`ifndef SYNTHESIS
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // A live frame's record still belongs to its burst when the set is taken
  a_record_current :
  assert property (@(posedge clk_i) disable iff (checks_off)
      push_i && !frame_replay_q |-> frame_record.burst_id == frame_burst_q);

  // Every drop at or before a frame's last vector is known before the set is taken
  logic done_valid_q;
  logic [RecordWidth-1:0] done_record_q;
  time_t done_last_q;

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
