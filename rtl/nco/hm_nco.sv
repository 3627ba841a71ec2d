// Carrier derotator
module hm_nco
  import hm_pkg::*;
#(
    parameter hm_build_t Build  = HmBuildDefault,
    parameter type       beat_t = hm_frame_beat_t,
    parameter type       rot_t  = hm_rot_beat_t,
    parameter type       desc_t = hm_desc_t,
    parameter type       upd_t  = hm_nco_update_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  beat_valid_i,
    input  beat_t beat_i,
    input  logic  desc_valid_i,
    input  desc_t desc_i,
    input  logic  upd_valid_i,
    input  upd_t  upd_i,
    output logic  rot_valid_o,
    output rot_t  rot_o,
    output logic  desc_valid_o,
    output desc_t desc_o
);
  localparam int unsigned NumContexts = 2;
  localparam int unsigned LiveContext = 0;
  localparam int unsigned ReplayContext = 1;
  localparam int unsigned TimeDiffWidth = HmTimeWidth + 1;
  localparam int unsigned ProductWidth = HmFreqWidth + TimeDiffWidth;
  localparam int unsigned IndexWidth = 12;
  localparam int unsigned QuarterLog2 = IndexWidth - 2;
  localparam int unsigned RomAddrWidth = QuarterLog2 + 1;
  localparam int unsigned RomDataWidth = 14;
  localparam int unsigned TrigWidth = RomDataWidth + 1;
  localparam int unsigned IndexShift = HmPhaseWidth - IndexWidth;
  localparam int unsigned StartLatency = 3;
  localparam int unsigned PhaseLatency = StartLatency + 1;
  localparam int unsigned TrigLatency = PhaseLatency + 3;
  localparam int unsigned CmultLatency = 4;
  localparam int unsigned Latency = TrigLatency + CmultLatency;
  localparam int unsigned MinFrameGap = 8;
  localparam int unsigned PendingDepth = 2;
  localparam int unsigned BeatWidth = $bits(beat_t);
  localparam int unsigned TagWidth = 2 + HmAntIdxWidth;
  localparam logic [HmPhaseWidth-1:0] IndexRound = HmPhaseWidth'(1) << (IndexShift - 1);
  localparam logic [RomAddrWidth-1:0] QuarterTop = RomAddrWidth'(1) << QuarterLog2;

  typedef logic [HmPhaseWidth-1:0] phase_t;
  typedef logic [HmFreqWidth-1:0] freq_t;
  typedef logic [HmTimeWidth-1:0] time_t;
  typedef logic [HmSymIdxWidth-1:0] symbol_t;

  // Contexts
  logic [NumContexts-1:0] ctx_loaded_q;
  logic [NumContexts-1:0][HmBurstIdWidth-1:0] ctx_burst_q;
  freq_t [NumContexts-1:0] ctx_freq_q;
  logic [NumContexts-1:0][PendingDepth-1:0] pend_valid_q;
  symbol_t [NumContexts-1:0][PendingDepth-1:0] pend_symbol_q;
  freq_t [NumContexts-1:0][PendingDepth-1:0] pend_delta_q;
  phase_t [NumContexts-1:0] ctx_phase_q;
  time_t [NumContexts-1:0] ctx_time_q;

  // Frame start pipeline
  logic start_sel;
  logic start_load;
  logic start_apply;
  time_t start_time_diff;
  freq_t start_freq;
  // Only the low 32 bits of the advance matter, because phase wraps at one turn
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] advance;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [StartLatency-1:1] start_valid_q;
  logic [StartLatency-1:1] start_load_q;
  logic [StartLatency-1:1] start_sel_q;
  phase_t [StartLatency-1:1] start_ref_q;
  time_t [StartLatency-1:1] start_time_q;
  desc_t start_desc_q;
  phase_t frame_phase;
  phase_t frame_phase_q;
  freq_t frame_freq_q;
  desc_t frame_desc_q;
  desc_t out_desc_q;

  // Beat pipeline
  logic beat_valid_start;
  beat_t beat_start;
  logic beat_new_vector;
  logic [HmAntIdxWidth-1:0] last_antenna_q;
  phase_t beat_phase_q;
  freq_t run_freq_q;
  logic [IndexWidth-1:0] phase_index;
  logic [RomAddrWidth-1:0] rom_addr_a_q;
  logic [RomAddrWidth-1:0] rom_addr_b_q;
  logic [1:0] quadrant_q;
  logic [1:0] quadrant_rom_q;
  logic [RomDataWidth-1:0] sine_near;
  logic [RomDataWidth-1:0] sine_far;
  logic signed [TrigWidth-1:0] cos_q;
  logic signed [TrigWidth-1:0] sin_q;
  logic beat_valid_mult;
  beat_t beat_mult;
  logic beat_valid_out;
  logic out_first;
  logic out_last;
  logic [HmAntIdxWidth-1:0] out_antenna;
  logic signed [HmRotWidth-1:0] rot_re;
  logic signed [HmRotWidth-1:0] rot_im;

  // Pick the context of the arriving frame
  assign start_sel = desc_i.replay;
  assign start_load = (desc_i.kind == HmFrameCes1) || !ctx_loaded_q[start_sel] ||
      (desc_i.burst_id != ctx_burst_q[start_sel]);
  assign start_time_diff = desc_i.first_time - ctx_time_q[start_sel];

  // Land the oldest pending update on the data frame it names
  assign start_apply = !start_load && (desc_i.kind == HmFrameData) &&
      pend_valid_q[start_sel][0] && (pend_symbol_q[start_sel][0] == desc_i.symbol);
  assign start_freq = start_load ? freq_t'(desc_i.freq) :
      ctx_freq_q[start_sel] + (start_apply ? pend_delta_q[start_sel][0] : '0);

  // Advance of the old word since the reference time
  hm_mult #(
      .AWidth(HmFreqWidth),
      .BWidth(TimeDiffWidth)
  ) u_advance (
      .clk_i(clk_i),
      .a_i  (ctx_freq_q[start_sel]),
      .b_i  ({1'b0, start_time_diff}),
      .p_o  (advance)
  );

  // Update the frequency word, pending updates and burst of each context
  for (genvar c = 0; c < NumContexts; c++) begin : g_context
    logic starts;
    logic loads;
    logic lands;
    logic [HmBurstIdWidth-1:0] burst_next;
    logic takes_update;
    logic [PendingDepth-1:0] kept_valid;
    symbol_t [PendingDepth-1:0] kept_symbol;
    freq_t [PendingDepth-1:0] kept_delta;
    logic [PendingDepth-1:0] pend_valid_next;
    symbol_t [PendingDepth-1:0] pend_symbol_next;
    freq_t [PendingDepth-1:0] pend_delta_next;

    assign starts = desc_valid_i && (start_sel == 1'(c));
    assign loads = starts && start_load;
    assign lands = starts && start_apply;
    assign burst_next = loads ? desc_i.burst_id : ctx_burst_q[c];
    // A symbol below the credit count can only be one past 1023 that wrapped
    assign takes_update = upd_valid_i && (upd_i.replay == 1'(c)) && (ctx_loaded_q[c] || loads) &&
        (upd_i.burst_id == burst_next) && (upd_i.symbol >= HmSymIdxWidth'(HmSymbolCredits));

    // Drop the queue on a load, pop the landed entry
    always_comb begin
      kept_valid  = pend_valid_q[c];
      kept_symbol = pend_symbol_q[c];
      kept_delta  = pend_delta_q[c];
      if (loads) begin
        kept_valid = '0;
      end else if (lands) begin
        kept_valid     = {1'b0, pend_valid_q[c][1]};
        kept_symbol[0] = pend_symbol_q[c][1];
        kept_delta[0]  = pend_delta_q[c][1];
      end
    end

    // Append the new update behind the kept ones
    always_comb begin
      pend_valid_next  = kept_valid;
      pend_symbol_next = kept_symbol;
      pend_delta_next  = kept_delta;
      if (takes_update) begin
        if (!kept_valid[0]) begin
          pend_valid_next[0]  = 1'b1;
          pend_symbol_next[0] = upd_i.symbol;
          pend_delta_next[0]  = freq_t'(upd_i.delta);
        end else begin
          pend_valid_next[1]  = 1'b1;
          pend_symbol_next[1] = upd_i.symbol;
          pend_delta_next[1]  = freq_t'(upd_i.delta);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_loaded_q[c]  <= 1'b0;
        ctx_burst_q[c]   <= '0;
        ctx_freq_q[c]    <= '0;
        pend_valid_q[c]  <= '0;
        pend_symbol_q[c] <= '0;
        pend_delta_q[c]  <= '0;
      end else begin
        if (loads) begin
          ctx_loaded_q[c] <= 1'b1;
          ctx_burst_q[c]  <= desc_i.burst_id;
        end
        if (starts) begin
          ctx_freq_q[c] <= start_freq;
        end
        pend_valid_q[c]  <= pend_valid_next;
        pend_symbol_q[c] <= pend_symbol_next;
        pend_delta_q[c]  <= pend_delta_next;
      end
    end
  end

  // Carry the frame start to the product
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= '0;
    end else begin
      start_valid_q <= {start_valid_q[StartLatency-2:1], desc_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    start_load_q <= {start_load_q[StartLatency-2:1], start_load};
    start_sel_q  <= {start_sel_q[StartLatency-2:1], start_sel};
    start_ref_q  <= {start_ref_q[StartLatency-2:1], ctx_phase_q[start_sel]};
    start_time_q <= {start_time_q[StartLatency-2:1], desc_i.first_time};
    if (desc_valid_i) begin
      start_desc_q      <= desc_i;
      start_desc_q.freq <= start_freq;
    end
  end

  // Phase at the first useful sample
  assign frame_phase = start_load_q[StartLatency-1] ? '0 :
      start_ref_q[StartLatency-1] + phase_t'(advance);

  // Rebase the context on the frame start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_phase_q <= '0;
      ctx_time_q  <= '0;
    end else if (start_valid_q[StartLatency-1]) begin
      ctx_phase_q[start_sel_q[StartLatency-1]] <= frame_phase;
      ctx_time_q[start_sel_q[StartLatency-1]]  <= start_time_q[StartLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_q[StartLatency-1]) begin
      frame_phase_q <= frame_phase;
      frame_freq_q  <= start_desc_q.freq;
      frame_desc_q  <= start_desc_q;
    end
  end

  // Delay the beats to the frame start
  hm_valid_delay #(
      .Width(1),
      .Depth(StartLatency)
  ) u_beat_valid_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_i),
      .q_o   (beat_valid_start)
  );

  hm_delay #(
      .Width(BeatWidth),
      .Depth(StartLatency)
  ) u_beat_start (
      .clk_i(clk_i),
      .d_i  (beat_i),
      .q_o  (beat_start)
  );

  // Step the phase once per vector
  assign beat_new_vector = !beat_start.first && (beat_start.antenna <= last_antenna_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_antenna_q <= '0;
    end else if (beat_valid_start) begin
      last_antenna_q <= beat_start.antenna;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_start) begin
      if (beat_start.first) begin
        beat_phase_q <= frame_phase_q;
        run_freq_q   <= frame_freq_q;
      end else if (beat_new_vector) begin
        beat_phase_q <= beat_phase_q + run_freq_q;
      end
    end
  end

  // Round the phase to the table index
  assign phase_index = IndexWidth'((beat_phase_q + IndexRound) >> IndexShift);

  always_ff @(posedge clk_i) begin
    quadrant_q   <= phase_index[IndexWidth-1-:2];
    rom_addr_a_q <= {1'b0, phase_index[QuarterLog2-1:0]};
    rom_addr_b_q <= QuarterTop - {1'b0, phase_index[QuarterLog2-1:0]};
  end

  // Look up sine at k and at 1024 - k
  hm_nco_sine_rom u_rom (
      .clk_i   (clk_i),
      .addr_a_i(rom_addr_a_q),
      .addr_b_i(rom_addr_b_q),
      .data_a_o(sine_near),
      .data_b_o(sine_far)
  );

  always_ff @(posedge clk_i) begin
    quadrant_rom_q <= quadrant_q;
  end

  // Map the quadrant onto cosine and sine
  always_ff @(posedge clk_i) begin
    unique case (quadrant_rom_q)
      2'd0: begin
        cos_q <= TrigWidth'(sine_far);
        sin_q <= TrigWidth'(sine_near);
      end
      2'd1: begin
        cos_q <= -TrigWidth'(sine_near);
        sin_q <= TrigWidth'(sine_far);
      end
      2'd2: begin
        cos_q <= -TrigWidth'(sine_far);
        sin_q <= -TrigWidth'(sine_near);
      end
      default: begin
        cos_q <= TrigWidth'(sine_near);
        sin_q <= -TrigWidth'(sine_far);
      end
    endcase
  end

  // Align the samples with cosine and sine
  hm_valid_delay #(
      .Width(1),
      .Depth(TrigLatency - StartLatency)
  ) u_beat_valid_mult (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_start),
      .q_o   (beat_valid_mult)
  );

  hm_delay #(
      .Width(BeatWidth),
      .Depth(TrigLatency - StartLatency)
  ) u_beat_mult (
      .clk_i(clk_i),
      .d_i  (beat_start),
      .q_o  (beat_mult)
  );

  // Multiply by the conjugate of the phasor
  hm_cmult #(
      .AWidth   (HmSampleWidth),
      .BWidth   (TrigWidth),
      .OutWidth (HmRotWidth),
      .Shift    (RomDataWidth - 2),
      .Conjugate(1'b1)
  ) u_cmult (
      .clk_i (clk_i),
      .a_re_i(beat_mult.re),
      .a_im_i(beat_mult.im),
      .b_re_i(cos_q),
      .b_im_i(sin_q),
      .p_re_o(rot_re),
      .p_im_o(rot_im)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(CmultLatency)
  ) u_beat_valid_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_mult),
      .q_o   (beat_valid_out)
  );

  hm_delay #(
      .Width(TagWidth),
      .Depth(CmultLatency)
  ) u_tag_out (
      .clk_i(clk_i),
      .d_i  ({beat_mult.first, beat_mult.last, beat_mult.antenna}),
      .q_o  ({out_first, out_last, out_antenna})
  );

  // Hand the descriptor over with the first beat
  always_ff @(posedge clk_i) begin
    if (beat_valid_out && out_first) begin
      out_desc_q <= frame_desc_q;
    end
  end

  always_comb begin
    rot_o         = '0;
    rot_o.first   = out_first;
    rot_o.last    = out_last;
    rot_o.antenna = out_antenna;
    rot_o.re      = rot_re;
    rot_o.im      = rot_im;
  end

  assign rot_valid_o  = beat_valid_out;
  assign desc_valid_o = beat_valid_out && out_first;
  assign desc_o       = (beat_valid_out && out_first) ? frame_desc_q : out_desc_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Parameter checks
  initial begin
    assert (Build.num_antennas <= HmMaxAntennas)
    else $fatal(1, "hm_nco: too many antennas");
    assert (Latency == 11)
    else $fatal(1, "hm_nco: latency out of step with the specification");
    assert (LiveContext == 0 && ReplayContext == 1)
    else $fatal(1, "hm_nco: context numbering");
  end

  // Descriptor with the first beat only
  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      desc_valid_i |-> beat_valid_i && beat_i.first);
  a_first_has_desc :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      beat_valid_i && beat_i.first |-> desc_valid_i);

  // Frame starts far enough apart for the rebase
  a_frame_gap :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      desc_valid_i |=> !desc_valid_i [* MinFrameGap - 1]);

  // Output follows the input by the fixed latency
  a_latency :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      beat_valid_i ##Latency 1'b1 |-> rot_valid_o);
  a_out_desc_first :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      desc_valid_o |-> rot_valid_o && rot_o.first);
  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) rot_valid_o |-> !$isunknown(
      rot_o
  ));

  // Phase continuous across every frame start: the old word brings the phase to the first time
  freq_t [StartLatency-1:1] check_freq_q;
  time_t [StartLatency-1:1] check_diff_q;

  always_ff @(posedge clk_i) begin
    check_freq_q <= {check_freq_q[StartLatency-2:1], ctx_freq_q[start_sel]};
    check_diff_q <= {check_diff_q[StartLatency-2:1], start_time_diff};
  end

  a_phase_continuous :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      start_valid_q[StartLatency-1] && !start_load_q[StartLatency-1] |->
      frame_phase == start_ref_q[StartLatency-1] +
      phase_t'(check_freq_q[StartLatency-1] * check_diff_q[StartLatency-1]));

  for (genvar c = 0; c < NumContexts; c++) begin : g_context_checks
    // Pending queue never overflows
    a_pending_room :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        g_context[c].takes_update |-> !(&g_context[c].kept_valid));

    // A pending update is never overtaken by a later data frame of its burst
    a_not_overtaken :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
        g_context[c].starts && !start_load && (desc_i.kind == HmFrameData) &&
        pend_valid_q[c][0] |-> desc_i.symbol <= pend_symbol_q[c][0]);
  end

  // Loaded context after a frame start
  a_loaded :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) desc_valid_i |=> ctx_loaded_q[$past(
      start_sel
  )]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
