// Control register file

module hm_ctrl_regs
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type cfg_t = hm_cfg_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         apb_rst_ni,
    input  logic                                         psel_i,
    input  logic                                         penable_i,
    input  logic                                         pwrite_i,
    input  logic              [HmApbAddrWidth-1:0]       paddr_i,
    input  logic              [HmApbDataWidth-1:0]       pwdata_i,
    input  logic              [HmApbStrbWidth-1:0]       pstrb_i,
    input  logic              [               2:0]       pprot_i,
    output logic              [HmApbDataWidth-1:0]       prdata_o,
    output logic                                         pready_o,
    output logic                                         pslverr_o,
    output cfg_t                                         shadow_o,
    output logic                                         commit_o,
    output logic                                         clear_o,
    output logic                                         enable_o,
    output hm_ctrl_settings_t                            settings_o,
    input  hm_ctrl_status_t                              status_i,
    input  logic              [ HmNumCounters-1:0][31:0] counters_i,
    input  logic              [HmNumLastBurst-1:0][31:0] last_burst_i,
    input  logic              [    HmIrqWidth-1:0]       irq_events_i,
    output logic                                         irq_o
);

  localparam int unsigned DataWidth = HmApbDataWidth;
  localparam logic [HmApbAddrWidth-1:0] PilotSpan = HmApbAddrWidth'(4 * HmMaxPilotPairs);
  localparam logic [HmApbAddrWidth-1:0] CounterSpan = HmApbAddrWidth'(4 * HmNumCounters);
  localparam logic [HmApbAddrWidth-1:0] LastBurstSpan = HmApbAddrWidth'(4 * HmNumLastBurst);
  localparam int unsigned ReplayLog2 = $clog2(Build.replay_depth);
  localparam int unsigned RingLog2 = $clog2(Build.ring_depth);
  localparam cfg_t ShadowReset = cfg_t'(hm_ctrl_default_cfg(Build.num_antennas));

  typedef logic [DataWidth-1:0] word_t;

  cfg_t shadow_q;
  hm_ctrl_settings_t settings_q;
  logic enable_q;
  logic [HmIrqWidth-1:0] irq_status_q;
  logic [HmIrqWidth-1:0] irq_enable_q;
  logic irq_q;

  logic access;
  logic write;
  logic aligned;
  logic mapped;
  logic writable;
  word_t read_word;
  word_t strobe_mask;
  word_t write_word;
  logic [HmApbAddrWidth-1:0] pilot_offset;
  logic [HmApbAddrWidth-1:0] counter_offset;
  logic [HmApbAddrWidth-1:0] last_offset;
  logic pilot_hit;
  logic counter_hit;
  logic last_hit;

  // Decode the access
  assign pready_o = apb_rst_ni;
  assign access = psel_i && penable_i && apb_rst_ni;
  assign aligned = paddr_i[1:0] == 2'b00;
  assign pilot_offset = paddr_i - HmRegCfgPilot;
  assign counter_offset = paddr_i - HmRegCounter;
  assign last_offset = paddr_i - HmRegLastBurst;
  assign pilot_hit = aligned && (paddr_i >= HmRegCfgPilot) && (pilot_offset < PilotSpan);
  assign counter_hit = aligned && (paddr_i >= HmRegCounter) && (counter_offset < CounterSpan);
  assign last_hit = aligned && (paddr_i >= HmRegLastBurst) && (last_offset < LastBurstSpan);

  // Build the read view of the addressed register
  always_comb begin
    read_word = '0;
    mapped = aligned;
    writable = 1'b1;
    case (paddr_i)
      HmRegId: begin
        read_word = {HmIdCode, HmIdMajor, HmIdMinor};
        writable  = 1'b0;
      end
      HmRegBuild: begin
        read_word[2:0] = 3'(Build.num_antennas);
        read_word[7:4] = 4'(Build.fft_max_log2);
        read_word[12:8] = 5'(ReplayLog2);
        read_word[20:16] = 5'(RingLog2);
        writable = 1'b0;
      end
      HmRegCtrl: begin
        read_word[HmCtrlEnableBit] = enable_q;
      end
      HmRegStatus: begin
        read_word[0] = status_i.commit_busy;
        read_word[1] = status_i.commit_waiting;
        read_word[3:2] = status_i.result;
        read_word[8:4] = status_i.reason;
        read_word[13:12] = status_i.active_slot;
        read_word[18:16] = status_i.seq_state;
        read_word[19] = status_i.streaming;
        read_word[23:20] = status_i.ant_dropped;
        read_word[27:24] = status_i.ant_stalled;
        read_word[31:28] = status_i.slot_held;
        writable = 1'b0;
      end
      HmRegIrqStatus: begin
        read_word[HmIrqWidth-1:0] = irq_status_q;
      end
      HmRegIrqEnable: begin
        read_word[HmIrqWidth-1:0] = irq_enable_q;
      end
      HmRegAgc: begin
        read_word[15:0] = settings_q.agc_target;
        read_word[19:16] = settings_q.agc_step;
        read_word[31] = settings_q.agc_enable;
      end
      HmRegDrop: begin
        read_word[15:0]  = settings_q.stall_timeout;
        read_word[23:16] = settings_q.clip_limit;
      end
      HmRegBurstTimeout: begin
        read_word[HmTimeoutWidth-1:0] = settings_q.burst_timeout;
      end
      HmRegReplayTimeout: begin
        read_word[HmTimeoutWidth-1:0] = settings_q.replay_timeout;
      end
      HmRegAcqLock: begin
        read_word[HmLockWidth-1:0] = settings_q.acq_lock_threshold;
      end
      HmRegCfgTag: begin
        read_word[HmTagWidth-1:0] = shadow_q.tag;
      end
      HmRegCfgFft: begin
        read_word[HmFftLog2Width-1:0] = shadow_q.fft_log2;
        read_word[16+:HmCpWidth] = shadow_q.cp_len;
      end
      HmRegCfgAnt: begin
        read_word[HmPeriodWidth-1:0] = shadow_q.sample_period;
        read_word[8+:HmMaxAntennas]  = shadow_q.ant_mask;
      end
      HmRegCfgBand: begin
        read_word[HmHalfWidthWidth-1:0]  = shadow_q.occ_half;
        read_word[16+:HmPilotCountWidth] = shadow_q.pilot_pairs;
      end
      HmRegCfgMod: begin
        read_word[2:0] = shadow_q.modulation;
        read_word[8] = shadow_q.block_mode;
        read_word[18:16] = shadow_q.smooth_span;
        read_word[24+:HmTrackPeriodWidth] = shadow_q.track_period;
      end
      HmRegCfgSymbols: begin
        read_word[HmSymCountWidth-1:0] = shadow_q.num_symbols;
      end
      HmRegCfgAcq: begin
        read_word[HmWindowWidth-1:0] = shadow_q.acq_window;
        read_word[8+:HmPlateauWidth] = shadow_q.det_plateau;
      end
      HmRegCfgDet: begin
        read_word[HmThresholdWidth-1:0] = shadow_q.det_threshold;
      end
      default: begin
        writable = pilot_hit;
        if (pilot_hit) begin
          read_word[HmBinWidth-1:0] = shadow_q.pilot_bin[pilot_offset[5:2]];
        end else if (counter_hit) begin
          read_word = counters_i[counter_offset[4:2]];
        end else if (last_hit) begin
          read_word = last_burst_i[last_offset[4:2]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Merge the written bytes into the current value
  always_comb begin
    for (int b = 0; b < HmApbStrbWidth; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign write_word = (read_word & ~strobe_mask) | (pwdata_i & strobe_mask);

  // Flag unmapped addresses and writes to read-only registers
  assign pslverr_o = access && (!mapped || (pwrite_i && !writable));
  assign write = access && pwrite_i && mapped && writable;

  // Pulse commit and counter clear
  assign commit_o = write && (paddr_i == HmRegCtrl) && pstrb_i[0] && pwdata_i[HmCtrlCommitBit];
  assign clear_o = write && (paddr_i == HmRegCtrl) && pstrb_i[0] && pwdata_i[HmCtrlClearBit];

  // Control and front-end settings, block reset only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      settings_q <= HmSettingsReset;
    end else if (write) begin
      case (paddr_i)
        HmRegCtrl: begin
          enable_q <= write_word[HmCtrlEnableBit];
        end
        HmRegAgc: begin
          settings_q.agc_target <= write_word[15:0];
          settings_q.agc_step   <= write_word[19:16];
          settings_q.agc_enable <= write_word[31];
        end
        HmRegDrop: begin
          settings_q.stall_timeout <= write_word[15:0];
          settings_q.clip_limit <= write_word[23:16];
        end
        HmRegBurstTimeout: begin
          settings_q.burst_timeout <= write_word[HmTimeoutWidth-1:0];
        end
        HmRegReplayTimeout: begin
          settings_q.replay_timeout <= write_word[HmTimeoutWidth-1:0];
        end
        HmRegAcqLock: begin
          settings_q.acq_lock_threshold <= write_word[HmLockWidth-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Shadow configuration, APB reset
  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      shadow_q <= ShadowReset;
    end else if (write) begin
      case (paddr_i)
        HmRegCfgTag: begin
          shadow_q.tag <= write_word[HmTagWidth-1:0];
        end
        HmRegCfgFft: begin
          shadow_q.fft_log2 <= write_word[HmFftLog2Width-1:0];
          shadow_q.cp_len   <= write_word[16+:HmCpWidth];
        end
        HmRegCfgAnt: begin
          shadow_q.sample_period <= write_word[HmPeriodWidth-1:0];
          shadow_q.ant_mask <= write_word[8+:HmMaxAntennas];
        end
        HmRegCfgBand: begin
          shadow_q.occ_half <= write_word[HmHalfWidthWidth-1:0];
          shadow_q.pilot_pairs <= write_word[16+:HmPilotCountWidth];
        end
        HmRegCfgMod: begin
          shadow_q.modulation   <= hm_mod_e'(write_word[2:0]);
          shadow_q.block_mode   <= write_word[8];
          shadow_q.smooth_span  <= write_word[18:16];
          shadow_q.track_period <= write_word[24+:HmTrackPeriodWidth];
        end
        HmRegCfgSymbols: begin
          shadow_q.num_symbols <= write_word[HmSymCountWidth-1:0];
        end
        HmRegCfgAcq: begin
          shadow_q.acq_window  <= write_word[HmWindowWidth-1:0];
          shadow_q.det_plateau <= write_word[8+:HmPlateauWidth];
        end
        HmRegCfgDet: begin
          shadow_q.det_threshold <= write_word[HmThresholdWidth-1:0];
        end
        default: begin
          if (pilot_hit) begin
            shadow_q.pilot_bin[pilot_offset[5:2]] <= write_word[HmBinWidth-1:0];
          end
        end
      endcase
    end
  end

  // Interrupt status and enable. A new event wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write && (paddr_i == HmRegIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~(pwdata_i[HmIrqWidth-1:0] & strobe_mask[HmIrqWidth-1:0]))
            | irq_events_i;
      end else begin
        irq_status_q <= irq_status_q | irq_events_i;
      end
      if (write && (paddr_i == HmRegIrqEnable)) begin
        irq_enable_q <= write_word[HmIrqWidth-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign prdata_o = read_word;
  assign shadow_o = shadow_q;
  assign enable_o = enable_q;
  assign settings_o = settings_q;
  assign irq_o = irq_q;

  // Protection is not checked
  logic unused_prot;
  assign unused_prot = ^pprot_i;

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // APB protocol, checked while the slave is out of reset
  a_enable_after_select :
  assert property (@(posedge clk_i) disable iff (!apb_rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_address_stable :
  assert property (@(posedge clk_i) disable iff (!apb_rst_ni) psel_i && !penable_i |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));

  // Error only in an access phase
  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (!apb_rst_ni) pslverr_o |-> psel_i && penable_i);

  // Commit and clear come from one write
  a_commit_is_write :
  assert property (@(posedge clk_i) disable iff (!apb_rst_ni) commit_o |-> write);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
