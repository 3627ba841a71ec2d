// Readout issue of records and abort records

module hm_eq_issue
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build     = HmBuildLarge,
    localparam int unsigned NumSlots  = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth = hm_clog2(NumSlots),
    localparam int unsigned KWidth    = HmBinWidth + 1,
    localparam int unsigned AddrWidth = hm_clog2(NumSlots * (2 ** Build.fft_max_log2))
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  hm_cfg_slots_t                       cfg_slots_i,
    // Head of the readout order
    input  logic           [     SlotWidth-1:0] order_head_i,
    input  logic                                head_ready_i,
    input  logic           [   HmSlotWidth-1:0] head_cfg_slot_i,
    output logic           [     SlotWidth-1:0] issue_slot_o,
    input  logic           [   HmSlotWidth-1:0] issue_cfg_slot_i,
    // Abort record waiting in the cut table
    input  logic                                abort_found_i,
    input  logic           [HmBurstIdWidth-1:0] abort_burst_i,
    input  logic           [ HmSymIdxWidth-1:0] abort_last_i,
    input  logic                                abort_none_i,
    input  logic                                abort_fallback_i,
    input  logic                                abort_replay_i,
    input  logic           [   HmSlotWidth-1:0] abort_cfg_slot_i,
    // Room in the readout
    input  logic                                space_i,
    input  logic                                abort_busy_i,
    // Issue events
    output logic                                start_slot_o,
    output logic                                start_abort_o,
    output logic                                issue_end_o,
    // Tokens
    output logic                                tok_valid_o,
    output logic                                tok_header_o,
    output logic                                tok_data_o,
    output logic                                tok_skip_o,
    output logic                                tok_end_o,
    output logic                                tok_abort_o,
    output logic           [     SlotWidth-1:0] tok_slot_o,
    output logic signed    [        KWidth-1:0] tok_k_o,
    output hm_rec_header_t                      tok_abort_hdr_o,
    output logic                                tok_abort_replay_o,
    output logic           [   HmSlotWidth-1:0] tok_abort_slot_o,
    output logic           [     AddrWidth-1:0] ram_raddr_o
);

  localparam int unsigned NMaxLog2 = Build.fft_max_log2;

  typedef enum logic [1:0] {
    IssueIdle,
    IssueBody,
    IssueEnd
  } issue_state_e;

  issue_state_e issue_state_q;
  logic [SlotWidth-1:0] issue_slot_q;
  logic signed [KWidth-1:0] issue_k_q;
  logic signed [KWidth-1:0] issue_half;
  logic issue_pilot;
  logic issue_data;
  // Only the band, the pilot map, the FFT size and the tag are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t issue_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  logic tok_valid_q;
  logic tok_header_q;
  logic tok_data_q;
  logic tok_skip_q;
  logic tok_end_q;
  logic tok_abort_q;
  logic [SlotWidth-1:0] tok_slot_q;
  logic signed [KWidth-1:0] tok_k_q;
  logic [AddrWidth-1:0] raddr_q;
  hm_rec_header_t abort_hdr_q;
  logic abort_replay_q;
  logic [HmSlotWidth-1:0] abort_slot_q;

  // Skip DC and the pilot subcarriers of the symbol being read
  assign issue_cfg  = cfg_slots_i[issue_cfg_slot_i];
  assign issue_half = KWidth'(issue_cfg.occ_half);

  always_comb begin
    issue_pilot = 1'b0;
    for (int unsigned p = 0; p < HmMaxPilotPairs; p++) begin
      if (p < 32'(issue_cfg.pilot_pairs) && (issue_k_q == KWidth'($signed(
              issue_cfg.pilot_bin[p]
          )) || issue_k_q == KWidth'($signed(
              issue_cfg.pilot_bin[p]
          )) + 1)) begin
        issue_pilot = 1'b1;
      end
    end
  end

  // Choose between an abort record and the next record
  always_comb begin
    start_slot_o = 1'b0;
    start_abort_o = 1'b0;
    issue_data = 1'b0;
    issue_end_o = 1'b0;
    unique case (issue_state_q)
      IssueIdle: begin
        if (abort_found_i && !abort_busy_i && !(tok_valid_q && tok_abort_q) && space_i) begin
          start_abort_o = 1'b1;
        end else if (head_ready_i && space_i) begin
          start_slot_o = 1'b1;
        end
      end
      IssueBody: begin
        issue_data = space_i;
      end
      IssueEnd: begin
        issue_end_o = space_i;
      end
      default: begin
      end
    endcase
  end

  // Walk the subcarriers from -H to H
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= IssueIdle;
      issue_slot_q  <= '0;
      issue_k_q     <= '0;
    end else begin
      unique case (issue_state_q)
        IssueIdle: begin
          if (start_slot_o) begin
            issue_state_q <= IssueBody;
            issue_slot_q  <= order_head_i;
            issue_k_q     <= -KWidth'(cfg_slots_i[head_cfg_slot_i].occ_half);
          end
        end
        IssueBody: begin
          if (issue_data) begin
            issue_k_q <= issue_k_q + 1'b1;
            if (issue_k_q == issue_half) begin
              issue_state_q <= IssueEnd;
            end
          end
        end
        IssueEnd: begin
          if (issue_end_o) begin
            issue_state_q <= IssueIdle;
          end
        end
        default: begin
          issue_state_q <= IssueIdle;
        end
      endcase
    end
  end

  assign issue_slot_o = issue_slot_q;

  // Register the token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
    end else begin
      tok_valid_q <= start_slot_o || start_abort_o || issue_data || issue_end_o;
    end
  end

  always_ff @(posedge clk_i) begin
    tok_header_q <= start_slot_o;
    tok_data_q   <= issue_data;
    tok_skip_q   <= issue_k_q == '0 || issue_pilot;
    tok_end_q    <= issue_end_o;
    tok_abort_q  <= start_abort_o;
    tok_slot_q   <= start_slot_o ? order_head_i : issue_slot_q;
    tok_k_q      <= issue_k_q;
    raddr_q      <= {issue_slot_q, NMaxLog2'(issue_k_q) & NMaxLog2'((2 ** issue_cfg.fft_log2) - 1)};
    if (start_abort_o) begin
      abort_hdr_q <= '{
          burst_id: abort_burst_i,
          symbol: abort_last_i,
          tag: cfg_slots_i[abort_cfg_slot_i].tag,
          snr: '0,
          flags: '{
              first: abort_none_i,
              last: 1'b1,
              aborted: 1'b1,
              fallback: abort_fallback_i,
              ant_drop: 1'b0
          }
      };
      abort_replay_q <= abort_replay_i;
      abort_slot_q <= abort_cfg_slot_i;
    end
  end

  assign tok_valid_o = tok_valid_q;
  assign tok_header_o = tok_header_q;
  assign tok_data_o = tok_data_q;
  assign tok_skip_o = tok_skip_q;
  assign tok_end_o = tok_end_q;
  assign tok_abort_o = tok_abort_q;
  assign tok_slot_o = tok_slot_q;
  assign tok_k_o = tok_k_q;
  assign tok_abort_hdr_o = abort_hdr_q;
  assign tok_abort_replay_o = abort_replay_q;
  assign tok_abort_slot_o = abort_slot_q;
  assign ram_raddr_o = raddr_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // One issue event at a time, and a record walks only inside its band
  a_one_start :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {start_slot_o, start_abort_o}
  ));
  a_walk_in_band :
  assert property (@(posedge clk_i) disable iff (checks_off)
      issue_state_q == IssueBody |-> issue_k_q <= issue_half);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
