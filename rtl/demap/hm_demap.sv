// LLR demapper and output port

module hm_demap
  import hm_pkg::*;
#(
    parameter hm_build_t   Build       = HmBuildDefault,
    parameter type         rec_t       = hm_eq_rec_t,
    parameter int unsigned LlrFracBits = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      rec_valid_i,
    output logic                      rec_ready_o,
    input  rec_t                      rec_i,
    output logic                      m_tvalid_o,
    input  logic                      m_tready_i,
    output logic [HmOutDataWidth-1:0] m_tdata_o,
    output logic                      m_tuser_o,
    output logic                      m_tlast_o
);

  localparam int unsigned Lanes = HmLlrLanes;
  localparam int unsigned AxisBits = Lanes / 2;
  localparam int unsigned MetricWidth = HmEqWidth + 1;
  localparam int unsigned ConstWidth = 17;
  localparam int unsigned GainWidth = 24;
  localparam int unsigned GainShift = 8;
  localparam int unsigned ScaleWidth = HmReliabilityWidth + ConstWidth + 2;
  localparam int unsigned LaneProductWidth = MetricWidth + GainWidth + 1;
  localparam int unsigned LlrShift = 22 - LlrFracBits;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned Stages = 6;
  localparam int unsigned OutDepth = 10;
  localparam int unsigned CountWidth = hm_clog2(OutDepth + 1);
  localparam logic signed [HmLlrWidth-1:0] LlrMax = HmLlrWidth'(2 ** (HmLlrWidth - 1) - 1);

  typedef logic signed [MetricWidth-1:0] metric_t;
  typedef metric_t [Lanes-1:0] lane_metric_t;
  typedef metric_t [AxisBits-1:0] axis_metric_t;
  typedef logic [HmEqWidth-1:0] threshold_t;
  typedef threshold_t [AxisBits-1:1] thresholds_t;

  typedef struct packed {
    logic [HmOutDataWidth-1:0] data;
    logic user;
    logic last;
  } out_beat_t;

  typedef struct packed {
    logic header;
    logic last;
    logic [HmOutDataWidth-1:0] header_data;
  } beat_ctrl_t;

  logic alive_q;
  logic take;
  logic [Stages-1:0] stage_valid_q;
  logic [CountWidth-1:0] in_flight;
  logic [CountWidth-1:0] fifo_count;
  logic fifo_in_ready;

  beat_ctrl_t s1_ctrl_q;
  hm_mod_e s1_mod_q;
  logic signed [HmEqWidth-1:0] s1_re_q;
  logic signed [HmEqWidth-1:0] s1_im_q;
  logic [HmReliabilityWidth-1:0] s1_rel_q;

  logic [ConstWidth-1:0] scale_const;
  thresholds_t thresholds;
  axis_metric_t metric_re;
  axis_metric_t metric_im;
  lane_metric_t lane_metric;
  lane_metric_t lane_metric_late;
  logic signed [ScaleWidth-1:0] scale_product;
  logic [GainWidth-1:0] gain;
  logic signed [LaneProductWidth-1:0] lane_product[Lanes];
  logic [Lanes-1:0][HmLlrWidth-1:0] llr_q;
  beat_ctrl_t out_ctrl;
  logic out_valid;
  out_beat_t push_beat;
  out_beat_t head_beat;

  // Close the input until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Count beats in the pipeline to keep the FIFO from overflowing
  always_comb begin
    in_flight = '0;
    for (int unsigned i = 0; i < Stages; i++) begin
      in_flight = in_flight + CountWidth'(stage_valid_q[i]);
    end
  end

  assign rec_ready_o = alive_q && (32'(fifo_count) + 32'(in_flight) < OutDepth);
  assign take = rec_valid_i && rec_ready_o;

  // Valid shift register of the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], take};
    end
  end

  // Register the record beat
  always_ff @(posedge clk_i) begin
    s1_ctrl_q.header <= rec_i.header;
    s1_ctrl_q.last <= rec_i.last;
    s1_ctrl_q.header_data <= header_word(rec_i.hdr);
    s1_mod_q <= rec_i.modulation;
    s1_re_q <= rec_i.header ? '0 : rec_i.re;
    s1_im_q <= rec_i.header ? '0 : rec_i.im;
    s1_rel_q <= rec_i.header ? '0 : rec_i.reliability;
  end

  // Look up the scale constant and the thresholds
  always_comb begin
    thresholds = '0;
    unique case (s1_mod_q)
      HmModBpsk: begin
        scale_const = 17'd65536;
      end
      HmModQpsk: begin
        scale_const = 17'd46341;
      end
      HmModQam16: begin
        scale_const   = 17'd20724;
        thresholds[1] = 16'd2591;
      end
      HmModQam64: begin
        scale_const   = 17'd10112;
        thresholds[1] = 16'd2528;
        thresholds[2] = 16'd1264;
      end
      HmModQam256: begin
        scale_const   = 17'd5026;
        thresholds[1] = 16'd2513;
        thresholds[2] = 16'd1257;
        thresholds[3] = 16'd628;
      end
      default: begin
        scale_const = '0;
      end
    endcase
  end

  // Fold each axis into its bit metrics
  assign metric_re = axis_metrics(s1_re_q, thresholds);
  assign metric_im = axis_metrics(s1_im_q, thresholds);

  // Place the axis metrics on the lanes
  always_comb begin
    lane_metric = '0;
    unique case (s1_mod_q)
      HmModBpsk: begin
        lane_metric[0] = metric_re[0];
      end
      HmModQpsk: begin
        lane_metric[0] = metric_re[0];
        lane_metric[1] = metric_im[0];
      end
      HmModQam16: begin
        lane_metric[1:0] = metric_re[1:0];
        lane_metric[3:2] = metric_im[1:0];
      end
      HmModQam64: begin
        lane_metric[2:0] = metric_re[2:0];
        lane_metric[5:3] = metric_im[2:0];
      end
      HmModQam256: begin
        lane_metric[3:0] = metric_re[3:0];
        lane_metric[7:4] = metric_im[3:0];
      end
      default: begin
        lane_metric = '0;
      end
    endcase
  end

  // Scale the reliability by the modulation constant
  hm_mult #(
      .AWidth(HmReliabilityWidth + 1),
      .BWidth(ConstWidth + 1)
  ) u_mult_scale (
      .clk_i(clk_i),
      .a_i  ({1'b0, s1_rel_q}),
      .b_i  ({1'b0, scale_const}),
      .p_o  (scale_product)
  );

  assign gain = GainWidth'((scale_product + ScaleWidth'(2 ** (GainShift - 1))) >>> GainShift);

  hm_delay #(
      .Width($bits(lane_metric_t)),
      .Depth(MultLatency)
  ) u_metric_delay (
      .clk_i(clk_i),
      .d_i  (lane_metric),
      .q_o  (lane_metric_late)
  );

  // Multiply every lane metric by the gain
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    hm_mult #(
        .AWidth(MetricWidth),
        .BWidth(GainWidth + 1)
    ) u_mult_lane (
        .clk_i(clk_i),
        .a_i  (lane_metric_late[lane]),
        .b_i  ({1'b0, gain}),
        .p_o  (lane_product[lane])
    );

    // Round half up and saturate symmetrically
    always_ff @(posedge clk_i) begin
      llr_q[lane] <= round_saturate(lane_product[lane]);
    end
  end

  // Beat control alongside the datapath
  hm_delay #(
      .Width($bits(beat_ctrl_t)),
      .Depth(Stages - 1)
  ) u_ctrl_delay (
      .clk_i(clk_i),
      .d_i  (s1_ctrl_q),
      .q_o  (out_ctrl)
  );

  assign out_valid = stage_valid_q[Stages-1];

  // Assemble the output beat
  always_comb begin
    push_beat.user = out_ctrl.header;
    push_beat.last = out_ctrl.last;
    push_beat.data = out_ctrl.header ? out_ctrl.header_data : HmOutDataWidth'(llr_q);
  end

  hm_fifo #(
      .T    (out_beat_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_beat),
      .out_valid_o(m_tvalid_o),
      .out_ready_i(m_tready_i),
      .out_data_o (head_beat),
      .count_o    (fifo_count)
  );

  assign m_tdata_o = head_beat.data;
  assign m_tuser_o = head_beat.user;
  assign m_tlast_o = head_beat.last;

  function automatic logic [HmOutDataWidth-1:0] header_word(input hm_rec_header_t hdr);
    logic [HmOutDataWidth-1:0] word;
    word = '0;
    word[7:0] = hdr.burst_id;
    word[17:8] = hdr.symbol;
    word[25:18] = hdr.tag;
    word[33:26] = hdr.snr;
    word[34] = hdr.flags.first;
    word[35] = hdr.flags.last;
    word[36] = hdr.flags.aborted;
    word[37] = hdr.flags.fallback;
    word[38] = hdr.flags.ant_drop;
    word[39] = hdr.flags.aborted && hdr.flags.first;
    return word;
  endfunction

  function automatic axis_metric_t axis_metrics(input logic signed [HmEqWidth-1:0] value,
                                                input thresholds_t limits);
    axis_metric_t metric;
    metric[0] = MetricWidth'(value);
    for (int unsigned j = 1; j < AxisBits; j++) begin
      metric[j] = (metric[j-1] < 0 ? -metric[j-1] : metric[j-1]) - MetricWidth'(limits[j]);
    end
    return metric;
  endfunction

  function automatic logic [HmLlrWidth-1:0] round_saturate(
      input logic signed [LaneProductWidth-1:0] product);
    logic signed [LaneProductWidth-1:0] rounded;
    rounded = (product + LaneProductWidth'(2 ** (LlrShift - 1))) >>> LlrShift;
    if (rounded > LaneProductWidth'(LlrMax)) begin
      return LlrMax;
    end else if (rounded < -LaneProductWidth'(LlrMax)) begin
      return -LlrMax;
    end
    return HmLlrWidth'(rounded);
  endfunction

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (LlrFracBits <= 8)
    else $fatal(1, "hm_demap: LlrFracBits must be 8 or less");
    assert (Build.num_antennas >= 1)
    else $fatal(1, "hm_demap: build without antennas");
  end

  // Output port closed in reset
  // Wait for the third edge in reset, because a reset net that powers up
  // low has no falling edge in simulation and its flops clear only at a
  // clock edge
  a_tvalid_in_reset :
  assert property (@(posedge clk_i) !rst_ni [*3] |-> !m_tvalid_o);
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni [*3] |-> !rec_ready_o);

  // AXI4-Stream master rules
  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      m_tvalid_o && !m_tready_i |=> m_tvalid_o);
  a_tdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      m_tvalid_o && !m_tready_i |=> $stable(
      m_tdata_o
  ) && $stable(
      m_tuser_o
  ) && $stable(
      m_tlast_o
  ));

  // Record stream from hm_eq
  a_rec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));

  // The FIFO never refuses a beat from the pipeline
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      out_valid |-> fifo_in_ready);
  a_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(fifo_count) + 32'(in_flight) <= OutDepth);

  // LLR lanes stay in the symmetric range
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_range
    a_llr_symmetric :
    assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
        m_tvalid_o && !m_tuser_o |-> m_tdata_o[HmLlrWidth*lane+:HmLlrWidth] != 6'b100000);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
