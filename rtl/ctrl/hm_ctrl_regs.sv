// Control register file

module hm_ctrl_regs
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type cfg_t = hm_cfg_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           apb_rst_ni,
    input  logic                                           psel_i,
    input  logic                                           penable_i,
    input  logic                                           pwrite_i,
    input  logic              [  HmApbAddrWidth-1:0]       paddr_i,
    input  logic              [  HmApbDataWidth-1:0]       pwdata_i,
    input  logic              [  HmApbStrbWidth-1:0]       pstrb_i,
    input  logic              [                 2:0]       pprot_i,
    output logic              [  HmApbDataWidth-1:0]       prdata_o,
    output logic                                           pready_o,
    output logic                                           pslverr_o,
    output cfg_t                                           shadow_o,
    output logic                                           commit_o,
    output logic                                           clear_o,
    output logic                                           enable_o,
    output hm_ctrl_settings_t                              settings_o,
    input  hm_ctrl_status_t                                status_i,
    input  logic              [HmStoreFreeWidth-1:0]       store_free_i,
    input  logic                                           replay_pending_i,
    input  logic              [   HmNumCounters-1:0][31:0] counters_i,
    input  logic              [  HmNumLastBurst-1:0][31:0] last_burst_i,
    input  logic              [   HmMaxAntennas-1:0][31:0] power_i,
    input  logic              [      HmIrqWidth-1:0]       irq_events_i,
    output logic                                           irq_o
);

  localparam logic [HmApbAddrWidth-1:0] SettingSpan = HmApbAddrWidth'(4 * HmNumSettingWords);
  localparam logic [HmApbAddrWidth-1:0] CfgSpan = HmApbAddrWidth'(4 * HmNumCfgWords);
  localparam logic [HmApbAddrWidth-1:0] PilotSpan = HmApbAddrWidth'(4 * HmMaxPilotPairs);
  localparam logic [HmApbAddrWidth-1:0] CounterSpan = HmApbAddrWidth'(4 * HmNumCounters);
  localparam logic [HmApbAddrWidth-1:0] LastBurstSpan = HmApbAddrWidth'(4 * HmNumLastBurst);
  localparam logic [HmApbAddrWidth-1:0] PowerSpan = HmApbAddrWidth'(4 * HmMaxAntennas);
  localparam int unsigned CounterIndexWidth = $clog2(HmNumCounters);
  localparam int unsigned LastIndexWidth = $clog2(HmNumLastBurst);
  localparam int unsigned PowerIndexWidth = $clog2(HmMaxAntennas);
  localparam int unsigned ReplayLog2 = $clog2(Build.replay_depth);
  localparam int unsigned RingLog2 = $clog2(Build.ring_depth);
  localparam int unsigned SettingIndexWidth = $clog2(HmNumSettingWords);
  localparam int unsigned ShadowIndexWidth = $clog2(HmNumShadowWords);
  localparam int unsigned IndexWidth = ShadowIndexWidth;
  localparam hm_shadow_words_t ShadowReset = hm_shadow_reset(Build.num_antennas);

  typedef enum logic [3:0] {
    SelectUnmapped,
    SelectId,
    SelectBuild,
    SelectCtrl,
    SelectStatus,
    SelectReplayStatus,
    SelectIrqStatus,
    SelectIrqEnable,
    SelectSetting,
    SelectShadow,
    SelectCounter,
    SelectLastBurst,
    SelectPower
  } select_e;

  hm_shadow_words_t shadow_q;
  hm_setting_words_t settings_q;
  logic enable_q;
  logic [HmIrqWidth-1:0] irq_status_q;
  logic [HmIrqWidth-1:0] irq_enable_q;
  logic irq_q;

  logic access;
  logic address_phase;
  logic aligned;
  logic [HmApbAddrWidth-1:0] setting_offset;
  logic [HmApbAddrWidth-1:0] cfg_offset;
  logic [HmApbAddrWidth-1:0] pilot_offset;
  logic [HmApbAddrWidth-1:0] counter_offset;
  logic [HmApbAddrWidth-1:0] last_offset;
  logic [HmApbAddrWidth-1:0] power_offset;
  select_e select_d;
  logic [IndexWidth-1:0] index_d;
  logic writable_d;
  logic error_d;
  select_e select_q;
  logic [IndexWidth-1:0] index_q;
  logic writable_q;
  logic error_q;
  logic write;
  hm_word_t read_word;
  hm_word_t strobe_mask;
  hm_word_t write_word;

  // Phases of a transfer
  assign pready_o = apb_rst_ni;
  assign access = psel_i && penable_i && apb_rst_ni;
  assign address_phase = psel_i && !access;

  // Decode the address in the setup phase
  assign aligned = paddr_i[1:0] == 2'b00;
  assign setting_offset = paddr_i - HmRegAgc;
  assign cfg_offset = paddr_i - HmRegCfgTag;
  assign pilot_offset = paddr_i - HmRegCfgPilot;
  assign counter_offset = paddr_i - HmRegCounter;
  assign last_offset = paddr_i - HmRegLastBurst;
  assign power_offset = paddr_i - HmRegAntPower;

  always_comb begin
    select_d = SelectUnmapped;
    index_d  = '0;
    case (paddr_i)
      HmRegId: select_d = SelectId;
      HmRegBuild: select_d = SelectBuild;
      HmRegCtrl: select_d = SelectCtrl;
      HmRegStatus: select_d = SelectStatus;
      HmRegReplayStatus: select_d = SelectReplayStatus;
      HmRegIrqStatus: select_d = SelectIrqStatus;
      HmRegIrqEnable: select_d = SelectIrqEnable;
      default: begin
        if (!aligned) begin
          select_d = SelectUnmapped;
        end else if ((paddr_i >= HmRegAgc) && (setting_offset < SettingSpan)) begin
          select_d = SelectSetting;
          index_d  = IndexWidth'(setting_offset[2+:SettingIndexWidth]);
        end else if ((paddr_i >= HmRegCfgTag) && (cfg_offset < CfgSpan)) begin
          select_d = SelectShadow;
          index_d  = cfg_offset[2+:IndexWidth];
        end else if ((paddr_i >= HmRegCfgPilot) && (pilot_offset < PilotSpan)) begin
          select_d = SelectShadow;
          index_d  = IndexWidth'(HmNumCfgWords) + pilot_offset[2+:IndexWidth];
        end else if ((paddr_i >= HmRegCounter) && (counter_offset < CounterSpan)) begin
          select_d = SelectCounter;
          index_d  = IndexWidth'(counter_offset[2+:CounterIndexWidth]);
        end else if ((paddr_i >= HmRegLastBurst) && (last_offset < LastBurstSpan)) begin
          select_d = SelectLastBurst;
          index_d  = IndexWidth'(last_offset[2+:LastIndexWidth]);
        end else if ((paddr_i >= HmRegAntPower) && (power_offset < PowerSpan)) begin
          select_d = SelectPower;
          index_d  = IndexWidth'(power_offset[2+:PowerIndexWidth]);
        end
      end
    endcase
  end

  assign writable_d = (select_d == SelectCtrl) || (select_d == SelectIrqStatus)
      || (select_d == SelectIrqEnable) || (select_d == SelectSetting) || (select_d == SelectShadow);
  assign error_d = (select_d == SelectUnmapped) || (pwrite_i && !writable_d);

  // Hold the decode for the access phase. These flops load in every cycle and have no reset, so
  // that a transfer left waiting by a reset still completes on its own address. An access phase
  // always follows a cycle with the same address, and pslverr clears after every completed access.
  always_ff @(posedge clk_i) begin
    select_q   <= select_d;
    index_q    <= index_d;
    writable_q <= writable_d;
    error_q    <= address_phase && error_d;
  end

  // Build the read view of the addressed register
  always_comb begin
    read_word = '0;
    case (select_q)
      SelectId: begin
        read_word = {HmIdCode, HmIdMajor, HmIdMinor};
      end
      SelectBuild: begin
        read_word[2:0]   = 3'(Build.num_antennas);
        read_word[7:4]   = 4'(Build.fft_max_log2);
        read_word[12:8]  = 5'(ReplayLog2);
        read_word[20:16] = 5'(RingLog2);
      end
      SelectCtrl: begin
        read_word[HmCtrlEnableBit] = enable_q;
      end
      SelectStatus: begin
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
      end
      SelectReplayStatus: begin
        read_word[HmStoreFreeWidth-1:0] = store_free_i;
        read_word[16] = replay_pending_i;
      end
      SelectIrqStatus: begin
        read_word[HmIrqWidth-1:0] = irq_status_q;
      end
      SelectIrqEnable: begin
        read_word[HmIrqWidth-1:0] = irq_enable_q;
      end
      SelectSetting: begin
        read_word = settings_q[index_q[SettingIndexWidth-1:0]];
      end
      SelectShadow: begin
        read_word = shadow_q[index_q[ShadowIndexWidth-1:0]];
      end
      SelectCounter: begin
        read_word = counters_i[index_q[CounterIndexWidth-1:0]];
      end
      SelectLastBurst: begin
        read_word = last_burst_i[index_q[LastIndexWidth-1:0]];
      end
      SelectPower: begin
        read_word = power_i[index_q[PowerIndexWidth-1:0]];
      end
      default: begin
        read_word = '0;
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
  assign pslverr_o = error_q && apb_rst_ni;
  assign write = access && pwrite_i && writable_q;

  // Pulse commit and counter clear
  assign commit_o = write && (select_q == SelectCtrl) && pstrb_i[0] && pwdata_i[HmCtrlCommitBit];
  assign clear_o = write && (select_q == SelectCtrl) && pstrb_i[0] && pwdata_i[HmCtrlClearBit];

  // Control and front-end settings, block reset only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      settings_q <= HmSettingReset;
    end else if (write) begin
      if (select_q == SelectCtrl) begin
        enable_q <= write_word[HmCtrlEnableBit];
      end
      if (select_q == SelectSetting) begin
        settings_q[index_q[SettingIndexWidth-1:0]] <=
            write_word & HmSettingMask[index_q[SettingIndexWidth-1:0]];
      end
    end
  end

  // Shadow configuration, APB reset
  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      shadow_q <= ShadowReset;
    end else if (write && (select_q == SelectShadow)) begin
      shadow_q[index_q] <= write_word & hm_shadow_mask(int'(index_q));
    end
  end

  // Interrupt status and enable. A new event wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write && (select_q == SelectIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~(pwdata_i[HmIrqWidth-1:0] & strobe_mask[HmIrqWidth-1:0]))
            | irq_events_i;
      end else begin
        irq_status_q <= irq_status_q | irq_events_i;
      end
      if (write && (select_q == SelectIrqEnable)) begin
        irq_enable_q <= write_word[HmIrqWidth-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign prdata_o = read_word;
  assign shadow_o = cfg_t'(hm_shadow_cfg(shadow_q));
  assign enable_o = enable_q;
  assign settings_o = hm_settings(settings_q);
  assign irq_o = irq_q;

  // Protection is not checked
  logic unused_prot;
  assign unused_prot = ^pprot_i;

`ifndef SYNTHESIS
  // Hold the checks off in reset and at time zero, where the state is random
  logic checks_off;
  assign checks_off = !apb_rst_ni || $time == 0;

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // APB protocol, checked while the slave is out of reset
  a_enable_after_select :
  assert property (@(posedge clk_i) disable iff (checks_off)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_address_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) psel_i && !penable_i |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));

  // Access phase uses the decode of its own address
  a_decode_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
      access |-> select_q == select_d && index_q == index_d && error_q == error_d);

  // Error only in an access phase
  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (checks_off) pslverr_o |-> psel_i && penable_i);

  // Commit and clear come from one write
  a_commit_is_write :
  assert property (@(posedge clk_i) disable iff (checks_off) commit_o |-> write);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
