// Symbol correction and record output

module hm_eq_readout
  import hm_pkg::*;
#(
    parameter  type         rec_t      = hm_eq_rec_t,
    localparam int unsigned NumSlots   = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth  = hm_clog2(NumSlots),
    localparam int unsigned KWidth     = HmBinWidth + 1,
    localparam int unsigned EntryWidth = 2 * HmEqWidth + HmReliabilityWidth,
    parameter  int unsigned AddrWidth  = 13
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                tok_valid_i,
    input  logic                                tok_header_i,
    input  logic                                tok_data_i,
    input  logic                                tok_skip_i,
    input  logic                                tok_end_i,
    input  logic                                tok_abort_i,
    input  logic           [     SlotWidth-1:0] tok_slot_i,
    input  logic signed    [        KWidth-1:0] tok_k_i,
    input  logic signed    [     HmEqWidth-1:0] tok_cpe_re_i,
    input  logic signed    [     HmEqWidth-1:0] tok_cpe_im_i,
    input  logic signed    [     HmEqWidth-1:0] tok_slope_i,
    input  hm_rec_header_t                      tok_abort_hdr_i,
    input  logic                                tok_abort_replay_i,
    input  logic           [   HmSlotWidth-1:0] tok_abort_slot_i,
    output logic                                space_o,
    output logic                                abort_busy_o,
    input  logic           [     AddrWidth-1:0] tok_raddr_i,
    output logic                                ram_ren_o,
    output logic           [     AddrWidth-1:0] ram_raddr_o,
    input  logic           [    EntryWidth-1:0] ram_rdata_i,
    output logic           [     SlotWidth-1:0] head_slot_o,
    input  hm_rec_header_t                      head_hdr_i,
    input  hm_mod_e                             head_mod_i,
    input  logic                                head_replay_i,
    input  logic           [   HmSlotWidth-1:0] head_cfg_slot_i,
    input  logic                                head_discard_i,
    output logic                                release_o,
    output logic           [     SlotWidth-1:0] release_slot_o,
    output logic                                rec_valid_o,
    input  logic                                rec_ready_i,
    output rec_t                                rec_o,
    output logic                                burst_done_o,
    output logic           [HmBurstIdWidth-1:0] burst_done_id_o,
    output logic                                burst_done_replay_o,
    output logic           [   HmSlotWidth-1:0] burst_done_slot_o,
    output logic           [    HmSnrWidth-1:0] burst_done_snr_o
);

  localparam int unsigned Depth = 48;
  localparam int unsigned CountWidth = hm_clog2(Depth + 1);
  localparam int unsigned CordicStages = 16;
  localparam int unsigned CordicLatency = 2 * CordicStages + 2;
  localparam int unsigned PhasorWidth = HmEqWidth + 2;
  localparam int unsigned RampWidth = HmEqWidth + KWidth;
  localparam int unsigned AngleShift = 14;
  localparam int unsigned AngleStage = 3;
  localparam int unsigned PhasorStage = AngleStage + CordicLatency;
  localparam int unsigned CmultLatency = 4;
  localparam int unsigned Latency = PhasorStage + CmultLatency;
  localparam int unsigned FlightWidth = hm_clog2(Latency + 2);

  typedef struct packed {
    logic header;
    logic data;
    logic skip;
    logic end_mark;
    logic abort_record;
    logic [SlotWidth-1:0] slot;
  } token_t;

  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSnrWidth-1:0] snr;
  } finished_t;

  typedef struct packed {
    logic header;
    logic abort_record;
    logic last;
    logic [SlotWidth-1:0] slot;
    logic signed [HmEqWidth-1:0] re;
    logic signed [HmEqWidth-1:0] im;
    logic [HmReliabilityWidth-1:0] reliability;
  } entry_t;

  token_t in_token;
  token_t exit_token;
  logic exit_valid;
  logic [FlightWidth-1:0] in_flight_q;
  logic [CountWidth-1:0] fifo_count;
  logic fifo_in_ready;

  logic signed [RampWidth-1:0] ramp;
  logic signed [31:0] angle_q;
  logic signed [HmEqWidth-1:0] cpe_re_late;
  logic signed [HmEqWidth-1:0] cpe_im_late;
  logic signed [PhasorWidth-1:0] phasor_re;
  logic signed [PhasorWidth-1:0] phasor_im;
  // Only the rotated vector of the CORDIC is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [31:0] phasor_angle;
  logic phasor_valid;
  logic phasor_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryWidth-1:0] entry_late;
  logic signed [HmEqWidth-1:0] out_re;
  logic signed [HmEqWidth-1:0] out_im;
  logic [HmReliabilityWidth-1:0] reliability_late;

  logic held_valid_q;
  entry_t held_q;
  entry_t new_entry;
  logic push;
  entry_t push_entry;
  logic head_valid;
  entry_t head_entry;
  logic pop;
  logic drop;
  logic offered_q;
  logic record_done;
  logic final_done;

  logic abort_busy_q;
  hm_rec_header_t abort_hdr_q;
  logic abort_replay_q;
  logic [HmSlotWidth-1:0] abort_slot_q;
  finished_t finished_q[2];
  logic [HmSnrWidth-1:0] abort_snr;

  assign in_token = '{
          header: tok_header_i,
          data: tok_data_i,
          skip: tok_skip_i,
          end_mark: tok_end_i,
          abort_record: tok_abort_i,
          slot: tok_slot_i
      };

  // Tokens in the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightWidth'(tok_valid_i) - FlightWidth'(exit_valid);
    end
  end

  // Reserve one entry for the token register of the issuer
  assign space_o = 32'(fifo_count) + 32'(in_flight_q) + 32'(held_valid_q) + 1 < Depth;

  // Ramp angle of the subcarrier
  hm_mult #(
      .AWidth(HmEqWidth),
      .BWidth(KWidth)
  ) u_mult_ramp (
      .clk_i(clk_i),
      .a_i  (tok_slope_i),
      .b_i  (tok_k_i),
      .p_o  (ramp)
  );

  always_ff @(posedge clk_i) begin
    angle_q <= -(32'(ramp) <<< AngleShift);
  end

  hm_delay #(
      .Width(2 * HmEqWidth),
      .Depth(AngleStage)
  ) u_cpe_delay (
      .clk_i(clk_i),
      .d_i  ({tok_cpe_re_i, tok_cpe_im_i}),
      .q_o  ({cpe_re_late, cpe_im_late})
  );

  // Rotate the scaled common-phase phasor by the ramp angle
  hm_cordic #(
      .Width    (HmEqWidth),
      .Stages   (CordicStages),
      .Vectoring(1'b0),
      .T        (logic)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (1'b1),
      .in_user_i  (1'b0),
      .x_i        (cpe_re_late),
      .y_i        (cpe_im_late),
      .z_i        (angle_q),
      .out_valid_o(phasor_valid),
      .out_user_o (phasor_user),
      .x_o        (phasor_re),
      .y_o        (phasor_im),
      .z_o        (phasor_angle)
  );

  // Read the buffer late instead of delaying the read word, because the
  // address is much narrower. The read word is registered once before the
  // multiplier, to cover the macro's clock-to-output time.
  hm_valid_delay #(
      .Width(1),
      .Depth(PhasorStage - 2)
  ) u_ren_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tok_valid_i),
      .q_o   (ram_ren_o)
  );

  hm_delay #(
      .Width(AddrWidth),
      .Depth(PhasorStage - 2)
  ) u_raddr_delay (
      .clk_i(clk_i),
      .d_i  (tok_raddr_i),
      .q_o  (ram_raddr_o)
  );

  hm_delay #(
      .Width(EntryWidth),
      .Depth(1)
  ) u_entry_delay (
      .clk_i(clk_i),
      .d_i  (ram_rdata_i),
      .q_o  (entry_late)
  );

  // Apply the phasor
  hm_cmult #(
      .AWidth   (HmEqWidth),
      .BWidth   (PhasorWidth),
      .OutWidth (HmEqWidth),
      .Shift    (14),
      .Conjugate(1'b0)
  ) u_cmult_fix (
      .clk_i (clk_i),
      .a_re_i(entry_late[EntryWidth-1-:HmEqWidth]),
      .a_im_i(entry_late[HmReliabilityWidth+:HmEqWidth]),
      .b_re_i(phasor_re),
      .b_im_i(phasor_im),
      .p_re_o(out_re),
      .p_im_o(out_im)
  );

  hm_delay #(
      .Width(HmReliabilityWidth),
      .Depth(CmultLatency)
  ) u_rel_delay (
      .clk_i(clk_i),
      .d_i  (entry_late[HmReliabilityWidth-1:0]),
      .q_o  (reliability_late)
  );

  // Token alongside the datapath
  hm_valid_delay #(
      .Width(1),
      .Depth(Latency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tok_valid_i),
      .q_o   (exit_valid)
  );

  hm_delay #(
      .Width($bits(token_t)),
      .Depth(Latency)
  ) u_token_delay (
      .clk_i(clk_i),
      .d_i  (in_token),
      .q_o  (exit_token)
  );

  assign new_entry = '{
          header: 1'b0,
          abort_record: 1'b0,
          last: 1'b0,
          slot: exit_token.slot,
          re: out_re,
          im: out_im,
          reliability: reliability_late
      };

  // Hold back one data beat so the last one can be marked
  always_comb begin
    push = 1'b0;
    push_entry = new_entry;
    if (exit_valid) begin
      if (exit_token.header || exit_token.abort_record) begin
        push = 1'b1;
        push_entry.header = exit_token.header;
        push_entry.abort_record = exit_token.abort_record;
        push_entry.last = exit_token.abort_record;
        push_entry.re = '0;
        push_entry.im = '0;
        push_entry.reliability = '0;
      end else if (exit_token.data && !exit_token.skip) begin
        push = held_valid_q;
        push_entry = held_q;
      end else if (exit_token.end_mark) begin
        push = held_valid_q;
        push_entry = held_q;
        push_entry.last = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (exit_valid) begin
      if (exit_token.data && !exit_token.skip) begin
        held_valid_q <= 1'b1;
      end else if (exit_token.end_mark) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (exit_valid && exit_token.data && !exit_token.skip) begin
      held_q <= new_entry;
    end
  end

  hm_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_entry),
      .out_valid_o(head_valid),
      .out_ready_i(rec_ready_i || drop),
      .out_data_o (head_entry),
      .count_o    (fifo_count)
  );

  // Abort header held until its record leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_busy_q <= 1'b0;
    end else if (tok_valid_i && tok_abort_i) begin
      abort_busy_q <= 1'b1;
    end else if (pop && head_entry.abort_record) begin
      abort_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_i && tok_abort_i) begin
      abort_hdr_q    <= tok_abort_hdr_i;
      abort_replay_q <= tok_abort_replay_i;
      abort_slot_q   <= tok_abort_slot_i;
    end
  end

  assign abort_busy_o = abort_busy_q;

  // Drop the beats of a record that a cut removed. A beat already offered
  // is still handed on, so the record stream never withdraws valid, and a
  // record cut after its header left ends without its last beat.
  assign head_slot_o = head_entry.slot;
  assign drop = head_valid && !head_entry.abort_record && head_discard_i && !offered_q;
  assign pop = head_valid && (rec_ready_i || drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= rec_valid_o && !rec_ready_i;
    end
  end

  // Build the record beat
  always_comb begin
    rec_o = '0;
    rec_o.header = head_entry.header || head_entry.abort_record;
    rec_o.last = head_entry.last;
    rec_o.hdr = head_entry.abort_record ? abort_hdr_q : head_hdr_i;
    rec_o.modulation = head_mod_i;
    rec_o.re = head_entry.re;
    rec_o.im = head_entry.im;
    rec_o.reliability = head_entry.reliability;
  end

  assign rec_valid_o = head_valid && !drop;

  // Slot release and burst end
  assign release_o = pop && !head_entry.header && !head_entry.abort_record && head_entry.last;
  assign release_slot_o = head_entry.slot;
  assign record_done = pop && !drop && !head_entry.abort_record && head_entry.last;
  assign final_done = record_done && head_hdr_i.flags.last;
  assign burst_done_o = final_done || (pop && head_entry.abort_record);
  assign burst_done_id_o = head_entry.abort_record ? abort_hdr_q.burst_id : head_hdr_i.burst_id;
  assign burst_done_replay_o = head_entry.abort_record ? abort_replay_q : head_replay_i;
  assign burst_done_slot_o = head_entry.abort_record ? abort_slot_q : head_cfg_slot_i;
  assign burst_done_snr_o = head_entry.abort_record ? abort_snr : head_hdr_i.snr;

  // Remember the SNR of the last whole record in each context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q[0] <= '0;
      finished_q[1] <= '0;
    end else if (record_done) begin
      finished_q[head_replay_i] <= '{
          valid: 1'b1,
          burst_id: head_hdr_i.burst_id,
          snr: head_hdr_i.snr
      };
    end
  end

  always_comb begin
    abort_snr = '0;
    for (int unsigned c = 0; c < 2; c++) begin
      if (finished_q[c].valid && finished_q[c].burst_id == abort_hdr_q.burst_id &&
          !abort_hdr_q.flags.first) begin
        abort_snr = finished_q[c].snr;
      end
    end
  end

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Buffer never overflows
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0) push |-> fifo_in_ready);
  a_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(fifo_count) + 32'(in_flight_q) + 32'(held_valid_q) <= Depth);
  a_token_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      tok_valid_i |-> 32'(fifo_count) + 32'(in_flight_q) + 32'(held_valid_q) < Depth);

  // One token kind at a time, and an end mark only after a data beat
  a_token_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0) tok_valid_i |-> $onehot(
      {tok_header_i, tok_data_i, tok_end_i, tok_abort_i}
  ));
  a_end_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      exit_valid && exit_token.end_mark |-> held_valid_q);
  a_one_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      tok_valid_i && tok_abort_i |-> !abort_busy_q);

  // Record stream handshake
  a_rec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      head_entry
  ));
  // Wait for the third edge in reset, because a reset net that powers up
  // low has no falling edge in simulation and its flops clear only at a
  // clock edge
  a_no_rec_in_reset :
  assert property (@(posedge clk_i) !rst_ni [* 3] |-> !rec_valid_o);

  // A dropped beat was never offered, and every burst end names one record
  a_drop_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0) drop |-> !offered_q);
  a_done_on_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      burst_done_o |-> rec_valid_o && rec_ready_i && rec_o.last);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
